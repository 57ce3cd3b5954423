# Commands of the simulator and the synthesis tool, kept here so that the
# rest of the project names no tool.

SIM_RUN := tools/sim.sh

# Structural check of the whole design: no latch, loop, undriven or multiply
# driven net.
ELAB_CMD = gatesyn lint --top cz_fabric --rules chip --no-latches -f $(RTL_F)

# Netlist test of the 2 by 2 mesh (make gls), on the netlists of the
# layout's synthesis step
GLS_RUN = MESH2_KINDS='$(MESH2_KINDS)' MESH2_PARAMS='$(MESH2_PARAMS)' tools/gls.sh
