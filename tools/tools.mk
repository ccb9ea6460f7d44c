# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# Simulator, one test: {filelist} {top} {seed} {args} are filled in by the runner
SIM_TEMPLATE   ?= poppy sim -f {filelist} --top {top} --seed {seed} {args}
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
