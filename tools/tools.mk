# Commands of the team's own tools, included by the top Makefile

# Tools that the flow needs on PATH besides the open ones
TEAM_TOOLS := gatesyn poppy

# Elaboration check of one build: no latch, loop, undriven or multiply driven net.
# $(1) is the file list, $(2) the top module and $(3) the log.
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) >$(3) 2>&1

# The elaboration warning of a read that can pass the end of an array
elab_overrun_pattern := ^Warning: \[SV-276\]

# Synthesis of one build at the slow corner, with the RAM wrappers on macros,
# and its timing and cell reports. $(1) is the file list, $(2) the top module,
# $(3) the constraints and $(4) the output folder.
SYNTH_THREADS ?= 8
synth_cmd = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) >$(4)/synth.log 2>&1
