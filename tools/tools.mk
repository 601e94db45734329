# simulator, synthesis and their options

SIM_RUN := tools/sim_run.sh
SIMULATORS ?= ci
ALL_SIMULATORS := poppy verilator
ELAB_CMD = gatesyn lint --rules chip --no-latches --top $(1) -f $(2)
SYNTH_CMD = bash tools/synth.sh $(1) $(2) $(3)
SYNTH_HIER_CMD = SYNTH_KEEP_MODULES="$(4)" bash tools/synth.sh $(1) $(2) $(3)
PNR_CMD = PNR_SYNTH_DIR=$(abspath $(BUILD))/synth bash tools/pnr.sh $(1) $(2)
EQUIV_CMD = bash tools/eqcheck_run.sh $(1) $(2) $(3) $(4) $(5)
EQUIV_UNITS_CMD = bash tools/eqcheck_units.sh $(1) $(2) $(3) $(4) $(5) $(6)
NETLIST_SIM_CMD = bash tools/gls_run.sh $(1) $(2) $(3)
