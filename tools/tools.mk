# Simulator: Verilator's options and C++ harnesses
SIM_VERILATE ?= poppy verilate

# Synthesis front end, used by make elab. It defines SYNTHESIS, reads the
# macro models as trusted black boxes and refuses latches, combinational
# loops, undriven and multiply driven nets.
SYN_ELAB ?= gatesyn lint --rules chip --no-latches
SYN_ELAB_MACROS = $(foreach model,$(MACRO_MODELS),--ours $(model))
SYN_ELAB_CMD = $(SYN_ELAB) $(SYN_ELAB_MACROS) --top $(1) $(addprefix -F ,$(2))

# Tools that CI requires on the machine
EDA_TOOLS := poppy gatesyn

# Synthesis of one top at the slow corner: netlist, cell counts and the
# stages that guide equivalence checking
SYN_SYNTH = tools/synth.sh $(1) $(2) $(3)

# Worst paths out of each unit of a synthesized nks_top, in the slack limit,
# and the worst that cross a unit boundary: netlist, slack limit (ps), units,
# count, output file
SYN_PATHS = gatesyn tools/inter_unit_paths.tcl $(1) $(2) $(3) > $(5).log 2>&1 && \
  tools/inter_unit_paths.py $(5).log $(4) > $(5)

# Equivalence of a netlist with the RTL: top, netlist, work folder, .f files.
# A top that sets TOP_RESET_SYNC has that synchronizer proved apart, and one
# that sets TOP_EQUIV_WALL_S has that wall budget in seconds for each proof.
SYN_EQUIV = RESET_SYNC=$($(1)_RESET_SYNC) EQUIV_WALL_S=$($(1)_EQUIV_WALL_S) tools/eqcheck.sh $(1) $(2) $(3) $(4)

# Place and route: the stock OpenROAD flow on the router, fed with the netlist
PNR_FLOW_VARS = OPENROAD_EXE=/usr/local/bin/laypnr POST_FLOORPLAN_TCL=$(CURDIR)/tools/align_port_clocks.tcl

# Four-state simulation of a netlist or the RTL from unknown state, with the
# cell models' timing off: $(1) top. The seed comes from run_gls.sh.
GLS_SIM = poppy sim -nospecify --top $(1)

# The same with a testbench that calls C++ through DPI: $(1) top, $(2) the
# shared library without its .so suffix
GLS_SIM_DPI = $(call GLS_SIM,$(1)) -sv_lib $(2)
