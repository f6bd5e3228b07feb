# Tool commands for the project's make targets

SIM_RUN      := tools/sim.sh
ELAB_CMD      = gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches \
                --blackbox fakeram7_64x256 -f $(ELAB_LIST)
SYNTH_TOP    := tools/synth_top.sh
MUTANT_RUN   := tools/mutant_run.sh
PNR_UNIT     := tools/pnr_unit.sh
GATE_SIM     := tools/gate_sim.sh
EQUIV_ROUTED_DIR = $(BUILD_DIR)/eqcheck/routed
