// Assertion macros for Rumba-RHM modules
`ifndef RHM_ASSERT_SVH
`define RHM_ASSERT_SVH

// Synthesis and the elaboration check see none of these.
`ifdef SYNTHESIS
`define RHM_NO_ASSERT
`endif

// Flag that is low until the first clock edge, in simulation only, for checks
// that must skip that edge
`ifndef SYNTHESIS
`define RHM_FIRST_EDGE(name, clk = clk_i) \
  logic name; \
  initial name = 1'b0; \
  always @(posedge clk) name <= 1'b1;
`else
`define RHM_FIRST_EDGE(name, clk = clk_i)
`endif

`ifndef RHM_NO_ASSERT

// Property holds on every cycle outside reset
`define RHM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Implication held for one cycle
`define RHM_ASSERT_IMPLY(name, cond, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (cond) |-> (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Valid/ready: payload stable and valid held until ready
`define RHM_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
      ((valid) && !(ready)) |=> (valid)) \
    else $error("%m: %s dropped valid before ready", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
      ((valid) && !(ready)) |=> $stable(data)) \
    else $error("%m: %s changed payload before ready", `"name`");

// Signal known outside reset
`define RHM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

// At most one bit set
`define RHM_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sig)) \
    else $error("%m: %s has more than one bit set", `"name`");

// Immediate check, for final blocks and elaboration-time parameters
`define RHM_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

// Cover point
`define RHM_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`else

`define RHM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define RHM_ASSERT_IMPLY(name, cond, prop, clk = clk_i, rst_n = rst_ni)
`define RHM_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni)
`define RHM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define RHM_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define RHM_ASSERT_INIT(name, cond)
`define RHM_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
