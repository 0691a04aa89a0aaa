# ============================================================================
# verilator.mk : compile levels of the Verilator benches
# ============================================================================

# Read by the make of each Verilator model after its own makefile. The class
# of the bench's top module holds the tests, which are most of the generated
# C++ and little of the run time. Its files are compiled at OPT_SLOW with the
# slow precompiled header, and the design and Verilator's runtime stay at
# OPT_FAST and OPT_GLOBAL. A bench whose top is inlined into the root class
# has no such files and is compiled at OPT_FAST throughout.
BENCH_CLASS := $(VM_PREFIX)_$(patsubst V%,%,$(VM_PREFIX))
BENCH_OBJS  := $(filter $(BENCH_CLASS).o $(BENCH_CLASS)__%.o,$(VK_OBJS_FAST))

# The level is given on make's command line, so it needs override here.
$(BENCH_OBJS): $(VK_PCH_H).slow.gch
$(BENCH_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(BENCH_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
