// Formal stand-in for rhm_quar_start: a cold start that finds the tables empty
// at once, which is the state that the harness's table memory starts in
module rhm_quar_start
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input static_cfg_t cfg_i,

    input  logic            enable_i,
    input  logic            warm_i,
    output logic            done_o,
    output logic            open_o,
    output slot_cnt_t [1:0] occupied_o,
    output logic      [1:0] lost_o,
    output logic      [1:0] rpt_lost_o,
    output logic            loss_o,
    output logic            repair_o,

    output logic     install_valid_o,
    input  logic     install_ready_i,
    output install_t install_o,

    output logic       req_valid_o,
    input  logic       req_ready_i,
    output meta_creq_t req_o,
    input  logic       rsp_valid_i,
    input  meta_crsp_t rsp_i
);

  logic started_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      open_q    <= 1'b0;
      done_o    <= 1'b0;
    end else begin
      done_o <= enable_i && !started_q;
      if (enable_i) begin
        started_q <= 1'b1;
      end
      if (done_o) begin
        open_q <= 1'b1;
      end
    end
  end

  assign open_o          = open_q;
  assign occupied_o      = '0;
  assign lost_o          = '0;
  assign rpt_lost_o      = '0;
  assign loss_o          = 1'b0;
  assign repair_o        = 1'b0;
  assign install_valid_o = 1'b0;
  assign install_o       = '0;
  assign req_valid_o     = 1'b0;
  assign req_o           = '0;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, warm_i, install_ready_i, req_ready_i, rsp_valid_i, rsp_i};

endmodule
