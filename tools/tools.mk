# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# Simulator, one test: {filelist} {top} {seed} {args} are filled in by the runner.
# Rows of one top and option set load the compiled image from the cache
# instead of compiling again. The simulator checks the image against the
# text of every source and include, so an edit or a mutant copy recompiles.
SIM_CACHE      ?= $(abspath $(BUILD))/sim-cache
SIM_TEMPLATE   ?= poppy sim --cache $(SIM_CACHE) -f {filelist} --top {top} --seed {seed} {args}
SIM_BUILD_TEMPLATE ?= poppy sim --lint-only -f {filelist} --top {top} {args}
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {module}

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD        = gatesyn lint --top pcpm_top --rules chip --no-latches \
                  --ours rtl/sim/fakeram7_256x32.v --ours rtl/sim/fakeram7_2048x39.v \
                  --blackbox fakeram7_256x32 --blackbox fakeram7_2048x39 \
                  -f rtl/pcpm_syn.f

# Synthesis of the full design at the slow corner
SYNTH_CMD       = gatesyn tools/synth.tcl

SIM_TOOL_NAMES  = poppy
ELAB_TOOL_NAMES = gatesyn
