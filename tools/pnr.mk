# LAYOUT
# Each takes the block's name, top, file list, parameters, defines, cores and macro libraries
LAYOUT_COMMANDS = laypnr eqcheck
PNR_RUN = bash tools/pnr.sh
PNR_EQ_RUN = bash tools/pnr_eq.sh
PNR_SIM_RUN = bash tools/pnr_sim.sh
