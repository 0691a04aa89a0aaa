# ============================================================================
# config.mk : layout settings of the block for the ASAP7 flow
# ============================================================================

UOD_ROOT                 := $(abspath $(dir $(DESIGN_CONFIG))..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME        = uod_top
export DESIGN_NICKNAME    = uod_top
export PLATFORM           = asap7
export VERILOG_FILES      = $(SYNTH_NETLIST_FILES)
export SDC_FILE           = $(UOD_ROOT)/syn/uod_top.sdc

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL            = $(UOD_ROOT)/syn/async_checks_off.tcl
export POST_FLOORPLAN_TCL           = $(UOD_ROOT)/syn/async_checks_on.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(UOD_ROOT)/syn/async_checks_off.tcl
export PRE_GLOBAL_PLACE_TCL         = $(UOD_ROOT)/syn/async_checks_off.tcl
export POST_FINAL_REPORT_TCL        = $(UOD_ROOT)/syn/corner_report.tcl
