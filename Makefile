# ============================================================================
# Makefile : lint, simulation, synthesis and layout of the block
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -ec

TOP           := uod_top
RTL_LIST      := rtl/uod.f
TESTS_LIST    := dv/tests/tests.list
KNOWN_LIST    := dv/tests/known_issues.list
BUILD         ?= build
JOBS          ?= $(shell n=$$(nproc); echo $$(( n < 8 ? n : 8 )))
TEST_TIMEOUT  ?= 900
# A Verilator build of the top-level testbench can take longer than a run on
# a loaded machine, so it has a limit of its own.
BUILD_TIMEOUT ?= 2400

include tools/tools.mk

need_command   = command -v $(1) >/dev/null || { echo "error: $(1) is not on PATH" >&2; exit 1; }

.PHONY: ci lint test regress elab coverage coverage-report formal mutants ecs-full synth eqcheck \
              gls pnr pnr-report clean

ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) coverage-report
	$(MAKE) elab
	$(MAKE) formal
	$(MAKE) mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
LINT_BUILDS   := $(TOP):$(RTL_LIST)
LINT_WAIVERS  := rtl/lint.vlt
LINT_DIR      := $(BUILD)/lint
# The formal proofs read the RTL through Yosys's read_slang, which refuses a
# variable written by two processes (a shared loop index, the locals of a
# static function) where slang and Verilator accept it. Every Yosys warning is
# an error, and the reader's summary must report no warning.
LINT_YOSYS     = read_slang -f $(1) --top $(2); hierarchy -check -top $(2); proc; check -assert
LINT_YOSYS_OK := Build succeeded: 0 errors, 0 warnings

lint:
	@$(call need_command,verilator)
	@$(call need_command,slang)
	@$(call need_command,yosys)
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for build in $(LINT_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint $$top ($$list): verilator"; \
	  verilator --lint-only -Wall --default-language 1364-2005 $(LINT_WAIVERS) \
	    -f $$list --top-module $$top 2>&1 | tee $(LINT_DIR)/$$top.verilator.log || status=1; \
	  echo "lint $$top ($$list): slang"; \
	  slang -q --std 1364-2005 -Wextra -Werror --error-limit 0 \
	    -f $$list --top $$top 2>&1 | tee $(LINT_DIR)/$$top.slang.log || status=1; \
	  echo "lint $$top ($$list): yosys"; \
	  log=$(LINT_DIR)/$$top.yosys.log; \
	  if yosys -q -e '.*' -l $$log -p "$(call LINT_YOSYS,$$list,$$top)" >/dev/null 2>&1 && \
	     grep -qxF '$(LINT_YOSYS_OK)' $$log; then :; else \
	    grep -E '(warning|error):|^ERROR:' $$log | head -n 20; \
	    echo "error: yosys lint of $$top failed, see $$log" >&2; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
ECC_TABLES    := +ecc_double_table=$(BUILD)/ecc_double_table.hex \
                 +ecc_single_table=$(BUILD)/ecc_single_table.hex
# The design and Verilator's runtime are compiled at -O2, and the tests and
# other slow code at -O0 (dv/verilator.mk). The long top-level tests then run
# about four times faster than with everything at -O0, for about a third more
# compiler time. Each generated file is compiled on its own, so that the
# levels can differ by class and no compiler needs more than about 3 GB. The
# default groups one file for each build job, which took up to 7 GB a
# compiler at -j 2.
# Loops of more than 4 passes are kept as loops. With Verilator's default of
# 64, its unrolling of the testbench's loops took the top-level model to 15 GB
# and 746 MB of C++ (8 GB and 173 MB with 4), for about a fifth more run time.
VERILATOR_SIM := verilator --binary --timing --assert --unroll-count 4 \
                 --coverage-line --coverage-user \
                 --x-assign unique --x-initial unique \
                 --output-groups 0 \
                 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2 -f $(CURDIR)/dv/verilator.mk" \
                 -Wno-fatal -Wno-lint -Wno-style dv/coverage.vlt
# Runs with a random start state take random values for every variable that
# has no initial value, seeded by the test seed.
VERILATOR_RANDOM := +verilator+rand+reset+2
RUN_TESTS      = python3 scripts/run_tests.py \
                 --tests $(TESTS_LIST) --known $(KNOWN_LIST) \
                 --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
                 --build-timeout $(BUILD_TIMEOUT) \
                 --sim-label '$(SIM_LABEL)' --sim-run '$(SIM_RUN)' \
                 --verilator '$(VERILATOR_SIM)' --plusargs '$(ECC_TABLES)' \
                 --sim-random '$(SIM_RANDOM)' --verilator-random '$(VERILATOR_RANDOM)'

define ecc_tables
	@test -f scripts/ecc_tables.py || { echo "error: scripts/ecc_tables.py is missing" >&2; exit 1; }
	@mkdir -p $(BUILD)
	python3 scripts/ecc_tables.py --double $(BUILD)/ecc_double_table.hex \
	  --single $(BUILD)/ecc_single_table.hex
endef

test:
	@$(call need_command,$(firstword $(SIM)))
	@$(call need_command,verilator)
	$(ecc_tables)
	$(RUN_TESTS)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
COVERAGE_DIR  := $(BUILD)/coverage
COVERAGE_MIN  := 90
COVER_EXCLUDE := dv/cover_excluded.list

# regress runs every line of the test list in both simulators and coverage
# every line in Verilator alone, the lines marked ci=simulator included, and
# both then report. CI reports instead from the data that make test has just
# written (coverage-report).
define run_then_report
	$(ecc_tables)
	rm -rf $(COVERAGE_DIR)
	$(RUN_TESTS) --ignore-ci $(1) || touch $(COVERAGE_DIR)/tests_failed
	$(MAKE) coverage-report
endef

regress:
	@$(call need_command,$(firstword $(SIM)))
	@$(call need_command,verilator)
	@$(call need_command,verilator_coverage)
	$(call run_then_report,)

coverage:
	@$(call need_command,verilator_coverage)
	$(call run_then_report,--simulators verilator)

coverage-report:
	@$(call need_command,verilator_coverage)
	@ls $(COVERAGE_DIR)/data/*.dat >/dev/null 2>&1 || \
	  { echo "error: no coverage data in $(COVERAGE_DIR)/data, run make test first" >&2; exit 1; }
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat
	verilator_coverage --report summary $(COVERAGE_DIR)/merged.dat | tee $(COVERAGE_DIR)/summary.txt
	@status=0; \
	for kind in line branch; do \
	  value=$$(awk -v kind=$$kind '$$1 == kind && $$2 == ":" { sub("%", "", $$3); print $$3 }' \
	    $(COVERAGE_DIR)/summary.txt); \
	  if [ -z "$$value" ]; then echo "error: no $$kind coverage in the summary" >&2; exit 1; fi; \
	  echo "$$kind coverage $$value% (minimum $(COVERAGE_MIN)%)"; \
	  if awk -v v=$$value -v m=$(COVERAGE_MIN) 'BEGIN { exit !(v < m) }'; then \
	    echo "error: $$kind coverage is below $(COVERAGE_MIN)%" >&2; status=1; \
	  fi; \
	done; \
	for file in $$(grep -E '^rtl/.*\.v$$' $(RTL_LIST)); do \
	  if ! grep -qx "SF:$$file" $(COVERAGE_DIR)/merged.info && \
	     ! grep -q "coverage_off -file \"$$file\"" dv/coverage.vlt; then \
	    echo "error: $$file has no coverage data" >&2; status=1; \
	  fi; \
	done; \
	python3 scripts/cover_report.py --merged $(COVERAGE_DIR)/merged.dat \
	  --data $(COVERAGE_DIR)/data --runs $(BUILD)/tests/runs.tsv --excluded $(COVER_EXCLUDE) \
	  --known $(KNOWN_LIST) \
	  --output $(COVERAGE_DIR)/cover_points.txt || status=1; \
	if [ -e $(COVERAGE_DIR)/tests_failed ]; then \
	  echo "error: tests failed, so the coverage above is not a result" >&2; status=1; \
	fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
FORMAL_DIR    := $(BUILD)/formal

formal:
	@$(call need_command,sby)
	formal/run.sh $(FORMAL_DIR)

# ----------------------------------------------------------------------------
# Mutation tests
# ----------------------------------------------------------------------------
MUTANT_TABLE  := dv/mutants/mutants.tsv
MUTANT_DIR    := $(BUILD)/mutants
MUTANT_UNITS  ?=

mutants:
	@$(call need_command,$(firstword $(SIM)))
	@$(call need_command,slang)
	@$(call need_command,yosys)
	@$(call need_command,sby)
	@$(call need_command,yosys-smtbmc)
	@$(call need_command,bitwuzla)
	python3 scripts/mutants_run.py --table $(MUTANT_TABLE) --build $(MUTANT_DIR) \
	  --sim-run '$(SIM_RUN)' --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  $(if $(strip $(MUTANT_UNITS)),--units '$(strip $(MUTANT_UNITS))')

# ----------------------------------------------------------------------------
# Full-size ECS pass (outside CI)
# ----------------------------------------------------------------------------
ECS_FULL_DIR  := $(BUILD)/ecs_full
ECS_FULL_TOP  := uod_ecs_full_tb

ecs-full:
	@$(call need_command,verilator)
	@mkdir -p $(ECS_FULL_DIR)
	verilator --binary --timing --assert -O3 -MAKEFLAGS "OPT_FAST=-O2" \
	  -j $(JOBS) --Mdir $(ECS_FULL_DIR)/obj --top-module $(ECS_FULL_TOP) \
	  -o $(ECS_FULL_TOP) -f dv/unit/$(ECS_FULL_TOP).f > $(ECS_FULL_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(ECS_FULL_DIR)/build.log; exit 1; }
	time $(ECS_FULL_DIR)/obj/$(ECS_FULL_TOP) 2>&1 | tee $(ECS_FULL_DIR)/run.log
	@grep -q '^TEST PASSED' $(ECS_FULL_DIR)/run.log || \
	  { echo "error: the full ECS pass did not pass" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
ELAB_DIR      := $(BUILD)/elab

elab:
	@$(call need_command,$(firstword $(LINTSYN)))
	@mkdir -p $(ELAB_DIR)
	$(LINTSYN_RUN) 2>&1 | tee $(ELAB_DIR)/elab.log

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
FLOW_HOME     ?= /opt/orfs/flow
PLATFORM_DIR  := $(FLOW_HOME)/platforms/asap7
SYN_DIR       := $(BUILD)/synth
SYN_LIST      := $(SYN_DIR)/uod_syn.f
SYN_SDC       := syn/uod_top.sdc
SYN_NETLIST   := $(SYN_DIR)/$(TOP).v
SYN_RAM_MODEL := rtl/lib/uod_ram_1r1w.v
SYN_RAM_MACRO := rtl/lib/uod_ram_1r1w_macro.v
SYN_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_LIBS      := $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                 $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                 $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
SYN_REPORTS   := results cells area memories timing checkers log bist lookup
SYN_LATCHES   := D[HL]Lx[0-9]

# Tree checkers, kept as modules of their own. Each reduces 136 codeword bits
# to 8 syndrome bits, and a network of XOR cells needs at least 136 - 8 = 128
# reductions for that even where rows share terms, because a cell of k inputs
# joins at most k signals into one. XOR2 and XNOR2 count one each. The full
# adder's sum output is a three-input XNOR, which synthesis uses for parity
# trees, so it counts two. XOR formed from other cells is not counted, which
# can only make the check stricter. The count also takes in the XOR cells of
# the test inversion and of the compare, so it shows that the trees are there
# and not that every row is whole.
SYN_CHECKERS  := u_chk_wr u_chk_rd
SYN_XOR_CELLS := XOR2x*_ASAP7_75t_R:Y:1 XNOR2x*_ASAP7_75t_R:Y:1 FAx1_ASAP7_75t_R:SN:2
SYN_CHK_MIN_XOR := 128

# The eight entry decoders of the hard table are kept as modules as well, so
# their cells are counted. The parity of an entry's 24 stored bits alone needs
# 23 two-input reductions, which is the floor checked here.
SYN_DECODERS  := $(foreach entry,0 1 2 3 4 5 6 7,u_row.u_tab.g_dec[$(entry)].u_dec)
SYN_DEC_MIN_XOR := 23

# The self-test unit is kept as a module so that its cells are counted. Its
# compares need no XOR cell of their own, so no floor is set.
SYN_UNITS     := u_bist

synth:
	@$(call need_command,$(firstword $(SYNTH)))
	@mkdir -p $(SYN_DIR)
	@grep -qx '$(SYN_RAM_MODEL)' $(RTL_LIST) || \
	  { echo "error: $(RTL_LIST) does not list $(SYN_RAM_MODEL)" >&2; exit 1; }
	sed 's#^$(SYN_RAM_MODEL)$$#$(SYN_RAM_MACRO)#' $(RTL_LIST) > $(SYN_LIST)
	$(SYNTH_RUN) > $(SYN_DIR)/synth.log 2>&1 || { tail -n 40 $(SYN_DIR)/synth.log; exit 1; }
	awk -v dir=$(SYN_DIR) '/^#### report end/ { name = "" } \
	  /^#### report / && $$3 != "end" { name = $$3; printf "" > (dir "/" name ".rpt"); next } \
	  name != "" { print >> (dir "/" name ".rpt") }' $(SYN_DIR)/synth.log
	@for report in $(SYN_REPORTS); do \
	  test -e $(SYN_DIR)/$$report.rpt || \
	    { echo "error: synthesis report $$report is missing" >&2; exit 1; }; \
	  test -s $(SYN_DIR)/$$report.rpt || [ $$report = memories ] || \
	    { echo "error: synthesis report $$report is empty" >&2; exit 1; }; \
	done
	@if grep -E '$(SYN_LATCHES)' $(SYN_DIR)/cells.rpt; then \
	  echo "error: the netlist contains latches" >&2; exit 1; fi
	@cat $(SYN_DIR)/results.rpt
	python3 scripts/synth_checkers.py --netlist $(SYN_NETLIST) --top $(TOP) \
	  --instances $(SYN_CHECKERS) --weights $(foreach cell,$(SYN_XOR_CELLS),'$(cell)') --min-xor $(SYN_CHK_MIN_XOR) | \
	  tee $(SYN_DIR)/checkers.txt
	python3 scripts/synth_checkers.py --netlist $(SYN_NETLIST) --top $(TOP) --label decoder \
	  --instances $(foreach name,$(SYN_DECODERS),'$(name)') --weights $(foreach cell,$(SYN_XOR_CELLS),'$(cell)') \
	  --min-xor $(SYN_DEC_MIN_XOR) | tee $(SYN_DIR)/decoders.txt
	python3 scripts/synth_checkers.py --netlist $(SYN_NETLIST) --top $(TOP) --label unit \
	  --instances $(SYN_UNITS) --weights $(foreach cell,$(SYN_XOR_CELLS),'$(cell)') \
	  --min-xor 0 | tee $(SYN_DIR)/units.txt

# ----------------------------------------------------------------------------
# Equivalence check (outside CI)
# ----------------------------------------------------------------------------
# The routed netlist defaults to the layout of this build folder. Point
# PNR_NETLIST at another layout run to check that one.
PNR_NETLIST   ?= $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.v
EQ_DIR        := $(BUILD)/eqcheck

eqcheck: synth
	@$(call need_command,$(EQCHECK))
	@test -f $(PNR_NETLIST) || \
	  { echo "error: routed netlist $(PNR_NETLIST) is missing, run make pnr or set PNR_NETLIST" >&2; exit 1; }
	@status=0; \
	$(call EQCHECK_RUN,$(EQ_DIR)/synth,$(SYN_NETLIST)) || status=1; \
	$(call EQCHECK_RUN,$(EQ_DIR)/route,$(PNR_NETLIST)) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation (outside CI)
# ----------------------------------------------------------------------------
GLS_DIR       := $(BUILD)/gls
GLS_LIST      := $(GLS_DIR)/uod_gls.f
GLS_TOP       := tb_top
# Top-level tests of the test list, each with any plusargs of its own written
# after its name (x4_rw_stream+org_x4=1 runs x4_rw_stream with +org_x4=1)
GLS_TESTS     ?= wrm_flip_example rw_stream x4_rw_stream+org_x4=1 chk_selftest log_full_rate \
                 temp_change_rule temp_sensor nrr_idle rtab_reload_map bist_regs
GLS_SEED      ?= 1
GLS_MODELS    := $(addprefix $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_, \
                 AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
                 SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
GLS_MACROS    := dv/gls/fakeregfile_32x46.v
GLS_SUMMARY   := $(GLS_DIR)/summary.txt
# The log starts with the command, as the test runner writes it, so that the
# runner's own judge decides the run.
GLS_JUDGE     := import sys; sys.path.insert(0, "scripts"); import run_tests; \
                 sys.exit(run_tests.judge(0, sys.argv[1])[0] != "PASS")
# Printed by the testbench once its check of the control outputs from the
# first cycle after reset has sampled at least one cycle
GLS_KNOWN     := ^tb: control outputs known in [1-9][0-9]* cycles out of reset$$

# The netlist and the cell models take the place of the RTL list, and the
# bound assertion checkers stay out because they name RTL internals. UOD_GLS
# leaves out the fault pulse monitor and the forced-fault tests for the same
# reason. Every test runs, and the target fails if any of them fails.
gls: synth
	@$(call need_command,$(firstword $(SIM)))
	@test -n "$(strip $(GLS_TESTS))" || { echo "error: GLS_TESTS is empty" >&2; exit 1; }
	@for entry in $(GLS_TESTS); do \
	  grep -qE "^top $${entry%%+*}( |$$)" $(TESTS_LIST) || \
	    { echo "error: $${entry%%+*} is not a top-level test of $(TESTS_LIST)" >&2; exit 1; }; \
	done
	$(ecc_tables)
	@mkdir -p $(GLS_DIR)
	@grep -qx -- '-f $(RTL_LIST)' dv/tb.f && grep -qx -- '-f dv/sva.f' dv/tb.f || \
	  { echo "error: dv/tb.f no longer lists $(RTL_LIST) and dv/sva.f" >&2; exit 1; }
	@for file in $(GLS_MODELS); do \
	  test -f $$file || { echo "error: cell model $$file is missing" >&2; exit 1; }; done
	{ echo +define+UOD_GLS; echo $(SYN_NETLIST); for file in $(GLS_MODELS); do echo "-v $$file"; done; \
	  echo $(GLS_MACROS); sed -e '\#^-f $(RTL_LIST)$$#d' -e '\#^-f dv/sva.f$$#d' dv/tb.f; } > $(GLS_LIST)
	@status=0; : > $(GLS_SUMMARY); \
	for entry in $(GLS_TESTS); do \
	  test=$${entry%%+*}; plusargs=$${entry#"$$test"}; plusargs=$${plusargs//+/ +}; \
	  log=$(GLS_DIR)/$$test.$(GLS_SEED).log; \
	  command="$(GLS_RUN) +UOD_TEST=$$test +seed=$(GLS_SEED) $(ECC_TABLES)$$plusargs"; \
	  echo "gate-level run of $$test: $$command"; \
	  echo "$$command" > $$log; \
	  result=pass; \
	  if ! { time $$command >> $$log 2>&1; }; then \
	    result="FAIL (exit status)"; \
	  elif ! python3 -c '$(GLS_JUDGE)' $$log; then \
	    result="FAIL (judge)"; \
	  elif ! grep -qE '$(GLS_KNOWN)' $$log; then \
	    result="FAIL (no control-output check)"; \
	  fi; \
	  lines=8; [ "$$result" = pass ] || lines=40; \
	  grep -v '^COVER' $$log | tail -n $$lines || true; \
	  echo "$$test seed $(GLS_SEED)$$plusargs: $$result" | tee -a $(GLS_SUMMARY); \
	  [ "$$result" = pass ] || status=1; \
	done; \
	echo "gate-level runs:"; cat $(GLS_SUMMARY); \
	[ $$status -eq 0 ] || echo "error: a gate-level run failed, see $(GLS_DIR)" >&2; \
	exit $$status

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
PNR_DIR       := $(BUILD)/pnr
PNR_CORNERS   := WC BC
PNR_REPORT     = python3 scripts/pnr_report.py --flow-dir $(PNR_DIR) --design $(TOP) \
                 --corners $(PNR_CORNERS) --sdc $(SYN_SDC)

pnr: synth
	@mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SYNTH_NETLIST_FILES=$(abspath $(SYN_NETLIST)) \
	  NUM_CORES=$(JOBS) $(PNR_FLOW_VARS)
	$(PNR_REPORT) | tee $(PNR_DIR)/pnr_report.txt

pnr-report:
	$(PNR_REPORT)

clean:
	rm -rf $(BUILD)
