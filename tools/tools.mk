# Commands of the team's own tools, included by the top Makefile

# Tools that the flow needs on PATH besides the open ones
TEAM_TOOLS := gatesyn poppy

# Elaboration check of one build: no latch, loop, undriven or multiply driven net.
# $(1) is the file list, $(2) the top module and $(3) the log.
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) >$(3) 2>&1
