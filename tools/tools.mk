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

# The block clock and its uncertainty out of the top's constraints $(1), into
# $(2), for a unit synthesized alone. Fails unless all three lines are found.
clock_sdc_cmd = awk '/^set clock_period / || /^create_clock -name clk / {print} \
	  /^set_clock_uncertainty / {sub(/\[get_clocks \{clk clk_ports\}\]/, "[get_clocks clk]"); print}' \
	  $(1) >$(2) && \
	[[ $$(grep -c -e '^set clock_period ' -e '^create_clock -name clk ' \
	  -e '^set_clock_uncertainty .* \[get_clocks clk\]$$' $(2)) == 3 ]]

# Layout: the synthesis of synth_cmd with its stages kept in $(5) for the
# equivalence check; the stock OpenROAD flow on config $(1) in folder $(2) from
# netlist $(3); eqcheck of routed netlist $(3) against file list $(1) with top
# $(2) in folder $(4); and the testbench of file lists $(1) around netlist $(2),
# test $(3), in folder $(4), run from unknown values with the PDK's cell models.
PNR_CORES ?= 3
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
pnr_synth_cmd = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(PNR_CORES) $(5) >$(4)/synth.log 2>&1
layout_cmd = env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) PNR_NETLIST=$(abspath $(3)) \
	NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v laypnr) finish >$(2)/flow.log 2>&1
equiv_cmd = tools/equiv.sh $(1) $(2) $(3) $(4) >$(4)/equiv.log 2>&1
gate_sim_cmd = tools/simulate.sh rhm_tb "$(firstword $(1))" 1 $(4) $(addprefix -f ,$(wordlist 2,9,$(1))) \
	$(2) $(ASAP7_CELL_MODELS) -nospecify --threads $(PNR_CORES) +test=$(3) >$(4)/sim.log 2>&1
