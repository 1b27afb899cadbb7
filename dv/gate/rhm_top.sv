// Gate-level stand-in for rhm_top: the synthesized netlist (rhm_top_gates)
// behind the ports of the RTL, with the internal signals that the top-level
// testbench reads and a check that every control output is known out of reset
`include "rhm_assert.svh"

module rhm_top
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter bit QUAR_EN = HAS_QUAR,
    parameter bit PRAC_EN = HAS_PRAC
) (
    input logic clk_i,
    input logic rst_ni,

    // Request path
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  req_t     req_i,
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output req_out_t req_o,

    // Observed commands and throttle
    input  logic                 obs_valid_i,
    input  obs_t                 obs_i,
    output logic [NUM_BANKS-1:0] act_allow_o,
    output logic [NUM_BANKS-1:0] act_stop_o,

    // Injection
    output logic inj_valid_o,
    input  logic inj_ready_i,
    output inj_t inj_o,

    // Metadata port
    output logic      meta_req_valid_o,
    input  logic      meta_req_ready_i,
    output meta_req_t meta_req_o,
    input  logic      meta_rsp_valid_i,
    output logic      meta_rsp_ready_o,
    input  meta_rsp_t meta_rsp_i,
    input  logic      meta_idle_i,

    // APB4 and interrupt
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // PRAC alert, asynchronous level
    input logic prac_alert_i
);

  // Hot-row log, epoch state and tracker handshake, read by the testbench by
  // name. The synthesis of the layout keeps the units' ports, so they are
  // found there.
  logic log_valid;
  log_evt_t log_evt;
  epoch_info_t epoch;
  logic [NUM_RANKS-1:0] rcc_op_valid;
  logic [NUM_RANKS-1:0] rcc_op_ready;
  logic cache_scrub;
  loss_vec_t loss_all;

  assign log_valid    = u_gates.u_regs.log_valid_i;
  assign log_evt      = u_gates.u_regs.log_i;
  assign epoch        = u_gates.u_epoch.epoch_o;
  assign rcc_op_valid = u_gates.u_rcc.op_valid_i;
  assign rcc_op_ready = u_gates.u_rcc.op_ready_o;
  assign cache_scrub  = u_gates.u_epoch.cache_scrub_i;
  assign loss_all     = u_gates.u_epoch.loss_i;

  // Handshake of the victim refresh engine's injection port
  if (1) begin : u_vref
    logic inj_valid_o;
    logic inj_ready_i;
    assign inj_valid_o = u_gates.u_vref.inj_valid_o;
    assign inj_ready_i = u_gates.u_vref.inj_ready_i;
  end

  // The queue's table-lane wait counters exist only with assertions on, so
  // the netlist has none and top_sched_late reads zeros here
  if (1) begin : u_mitq
    logic [NUM_BANKS-1:0][31:0] table_wait_q;
    assign table_wait_q = '0;
  end

  rhm_top_gates u_gates (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .req_valid_o,
      .req_ready_i,
      .req_o,
      .obs_valid_i,
      .obs_i,
      .act_allow_o,
      .act_stop_o,
      .inj_valid_o,
      .inj_ready_i,
      .inj_o,
      .meta_req_valid_o,
      .meta_req_ready_i,
      .meta_req_o,
      .meta_rsp_valid_i,
      .meta_rsp_ready_o,
      .meta_rsp_i,
      .meta_idle_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .irq_o,
      .prac_alert_i
  );

  // The netlist holds the build options of its own file list
  `RHM_ASSERT_INIT(BuildCheck, QUAR_EN == HAS_QUAR && PRAC_EN == HAS_PRAC)

  // Control outputs known from the first cycle out of reset
  `RHM_ASSERT_KNOWN(ControlKnown, {req_ready_o, req_valid_o, act_allow_o, act_stop_o, inj_valid_o,
                                   meta_req_valid_o, meta_rsp_ready_o, pready_o, pslverr_o, irq_o})

endmodule
