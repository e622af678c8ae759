# Tool bindings for the make targets; only this folder names the tools
SIM_RUN = tools/sim_run.sh
ELAB_RUN = tools/elab.sh
SYNTH_RUN = tools/synth.sh
PNR_RUN = tools/pnr.sh
PNR_EQUIV_RUN = tools/pnr_equiv.sh
GATE_SIM_RUN = tools/gate_sim.sh
UNIT_EQUIV_RUN = tools/unit_equiv.sh
