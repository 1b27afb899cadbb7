// Formal stand-in for rhm_quar_ptr
//
// A command reads or writes the primary copy of its line only, with one
// request. Bad lines are out of the proof, so the mirror is never read and
// rhm_remap's walks never look at it either. The command is done in any cycle
// from the second after its answer (the free input finish_i, which rhm_quar
// leaves unconnected), so the stand-in has every timing of the real unit,
// whose done comes at least three cycles after its last answer.
module rhm_quar_ptr
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input row_t quar_base_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  ptr_cmd_t cmd_i,
    output logic     done_o,
    output logic     lost_o,
    output line_t    line_a_o,
    output line_t    line_b_o,
    output entry_t   entry_a_o,
    output logic     repair_o,

    output logic       req_valid_o,
    input  logic       req_ready_i,
    output meta_creq_t req_o,
    input  logic       rsp_valid_i,
    input  meta_crsp_t rsp_i,

    input logic finish_i
);

  logic busy_q;
  logic sent_q;
  logic answered_q;
  logic write_q;
  line_addr_t line_q;
  logic [LINE_BYTES-1:0] mask_q;
  line_t data_q;
  entry_idx_t entry_q;

  assign cmd_ready_o = !busy_q;
  assign req_valid_o = busy_q && !sent_q;

  always_comb begin
    req_o = '0;
    req_o.op = write_q ? META_WR : META_RD;
    req_o.addr = line_q;
    req_o.data = data_q;
    req_o.mask = write_q ? mask_q : '0;
    req_o.burst = BURST_NONE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      sent_q     <= 1'b0;
      answered_q <= 1'b0;
      write_q    <= 1'b0;
      line_q     <= '0;
      mask_q     <= '0;
      data_q     <= '0;
      entry_q    <= '0;
      done_o     <= 1'b0;
    end else begin
      done_o <= busy_q && answered_q && finish_i;

      if (cmd_valid_i && cmd_ready_o) begin
        busy_q     <= 1'b1;
        sent_q     <= 1'b0;
        answered_q <= 1'b0;
        write_q    <= cmd_i.op == PTR_WRITE;
        line_q     <= cmd_i.line_a;
        entry_q    <= cmd_i.entry;
        mask_q     <= LINE_BYTES'({PTR_BYTES{1'b1}}) << (cmd_i.entry * PTR_BYTES);
        data_q     <= line_t'(cmd_i.value) << (cmd_i.entry * ENTRY_W);
      end else if (busy_q && answered_q && finish_i) begin
        busy_q <= 1'b0;
      end else begin
        if (req_valid_o && req_ready_i) begin
          sent_q <= 1'b1;
        end
        if (rsp_valid_i && busy_q && sent_q) begin
          answered_q <= 1'b1;
          if (!write_q) begin
            data_q <= rsp_i.data;
          end
        end
      end
    end
  end

  assign lost_o = 1'b0;
  assign repair_o = 1'b0;
  assign line_a_o = data_q;
  assign line_b_o = data_q;
  assign entry_a_o = line_entry(data_q, entry_q);

  logic unused_inputs;
  assign unused_inputs = ^{quar_base_i, cmd_i.rpt, cmd_i.force_b, cmd_i.line_b, rsp_i.ctag,
                           rsp_i.status};

endmodule
