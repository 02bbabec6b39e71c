# OpenROAD flow settings for one block of the design. DESIGN_NAME and the
# netlist from synthesis are given by the caller (make pnr TOP=...).
export PLATFORM            = asap7
export DESIGN_NAME        ?= nks_common_sample
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(NKS_ROOT)/syn/constraints.sdc

# Memory macros, listed whole since a block places only those it uses
export ADDITIONAL_LEFS     = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) \
                                    $(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS     = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
                                    $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2
export POST_MACRO_PLACE_TCL = $(NKS_ROOT)/syn/regfile_pin_access.tcl
export POST_CTS_TCL        = $(NKS_ROOT)/syn/after_clock_tree.tcl
export POST_FINAL_REPORT_TCL = $(NKS_ROOT)/syn/corner_report.tcl

# Slow corner for setup, fast corner for hold
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.60

# Hold is repaired with 10 ps to spare, because detailed routing comes after
# the last repair and its wires move the early paths by a few picoseconds.
# Routing took 10.07 ps from one path of the decoder (a write address of its
# extrinsic RAM), so that block, and the whole block that holds it, keep 20 ps.
ifneq ($(filter $(DESIGN_NAME),nks_turbo_dec nks_top),)
export HOLD_SLACK_MARGIN   = 20
else
export HOLD_SLACK_MARGIN   = 10
endif
