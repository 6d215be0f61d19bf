# SIMULATOR
SIM_COMMANDS = poppy
SIM_RUN = poppy sim -f {filelist} --top {top} --seed {seed} --stop-after-errors 1000 {args}
SIM_BUILD_CHECK = poppy sim --lint-only -f {filelist} --top {top} {args}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}

# ELABORATION CHECK
SYNTH_COMMANDS = gatesyn
SYNTH_LINT = gatesyn lint --rules chip --no-latches

# SYNTHESIS
# Takes the top, file list, constraints, corner settings, output folder and thread count
SYNTH_RUN = bash tools/synth.sh

TOOL_COMMANDS = $(SIM_COMMANDS) $(SYNTH_COMMANDS)
