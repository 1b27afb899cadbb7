// Pointer-table line access with the mirror fallback
//
// A command reads or writes one pointer line in both of its copies through a
// metadata client. Each copy has a request register of its own, tagged with its
// index, so the two copies of a write or of a double read are outstanding
// together. A read that finds one copy bad (a bad status or a malformed
// entry) rewrites it with the whole good line before the command completes,
// and a line bad in both copies completes as lost. A write that times out is
// sent again.
`include "rhm_assert.svh"

module rhm_quar_ptr
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input row_t quar_base_i,

    // Commands
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  ptr_cmd_t cmd_i,
    output logic     done_o,
    output logic     lost_o,
    output line_t    line_a_o,
    output line_t    line_b_o,
    output entry_t   entry_a_o,
    output logic     repair_o,

    // Metadata client
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output meta_creq_t req_o,
    input  logic       rsp_valid_i,
    input  meta_crsp_t rsp_i
);

  typedef enum logic [1:0] {
    STEP_FIRST   = 2'd0,
    STEP_MIRROR  = 2'd1,
    STEP_REWRITE = 2'd2
  } step_e;

  typedef struct packed {
    logic pending;
    logic outstanding;
    meta_op_e op;
    line_addr_t addr;
    logic [LINE_BYTES-1:0] mask;
  } access_t;

  logic busy_q;
  step_e step_q, step_d;
  ptr_op_e op_q;
  logic rpt_q;
  logic force_q;
  line_addr_t line_a_q;
  line_addr_t line_b_q;
  access_t [1:0] access_q, access_d;
  line_t [1:0] data_q, data_d;
  logic [1:0] bad_q, bad_d;

  // Response register, checked in the cycle after
  logic rsp_valid_q;
  logic rsp_index_q;
  crsp_status_e rsp_status_q;
  line_t rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_index_q  <= 1'b0;
      rsp_status_q <= CRSP_OK;
      rsp_data_q   <= '0;
    end else begin
      rsp_valid_q <= rsp_valid_i && busy_q;
      if (rsp_valid_i) begin
        rsp_index_q  <= rsp_i.ctag[0];
        rsp_status_q <= rsp_i.status;
        rsp_data_q   <= rsp_i.data;
      end
    end
  end

  logic rsp_status_bad;
  logic rsp_bad;

  assign rsp_status_bad = !(rsp_status_q inside {CRSP_OK, CRSP_CORRECTED});
  assign rsp_bad = rsp_status_bad || line_bad(rsp_data_q, rpt_q, quar_base_i);

  // Request of the first pending copy
  logic issue_index;
  logic issue_any;

  assign issue_any = busy_q && ((access_q[0].pending && !access_q[0].outstanding) ||
                                (access_q[1].pending && !access_q[1].outstanding));
  assign issue_index = !(access_q[0].pending && !access_q[0].outstanding);

  always_comb begin
    req_o = '0;
    req_o.op = access_q[issue_index].op;
    req_o.addr = access_q[issue_index].addr;
    req_o.data = data_q[issue_index];
    req_o.mask = access_q[issue_index].mask;
    req_o.burst = BURST_NONE;
    req_o.ctag = META_CTAG_W'(issue_index);
  end

  assign req_valid_o = issue_any;

  // Both copies answered
  logic settled;

  assign settled = busy_q && !rsp_valid_q && !access_q[0].pending && !access_q[1].pending;

  // Command and copy control
  logic start;
  logic finish;
  logic lost_d;
  logic repair_d;
  logic a_from_b;
  logic [LINE_BYTES-1:0] entry_mask;
  line_t entry_line;
  access_t [1:0] cmd_access;

  assign start = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = !busy_q;
  assign entry_mask = LINE_BYTES'({PTR_BYTES{1'b1}}) << (cmd_i.entry * PTR_BYTES);
  assign entry_line = line_t'(cmd_i.value) << (cmd_i.entry * ENTRY_W);

  function automatic access_t read_access(input line_addr_t addr);
    access_t access;
    access.pending = 1'b1;
    access.outstanding = 1'b0;
    access.op = META_RD;
    access.addr = addr;
    access.mask = '0;
    return access;
  endfunction

  function automatic access_t write_access(input line_addr_t addr,
                                           input logic [LINE_BYTES-1:0] mask);
    access_t access;
    access.pending = 1'b1;
    access.outstanding = 1'b0;
    access.op = META_WR;
    access.addr = addr;
    access.mask = mask;
    return access;
  endfunction

  always_comb begin
    access_d = access_q;
    data_d = data_q;
    bad_d = bad_q;
    step_d = step_q;
    finish = 1'b0;
    lost_d = 1'b0;
    repair_d = 1'b0;
    a_from_b = 1'b0;

    if (req_valid_o && req_ready_i) begin
      access_d[issue_index].outstanding = 1'b1;
    end

    // Answers. A write answered with a time-out goes out again.
    if (rsp_valid_q) begin
      access_d[rsp_index_q].outstanding = 1'b0;
      if (access_q[rsp_index_q].op == META_RD) begin
        access_d[rsp_index_q].pending = 1'b0;
        data_d[rsp_index_q] = rsp_data_q;
        bad_d[rsp_index_q] = rsp_bad;
      end else if (rsp_status_q != CRSP_TIMEOUT) begin
        access_d[rsp_index_q].pending = 1'b0;
      end
    end

    // Next step once both copies are quiet
    if (settled) begin
      case (step_q)
        STEP_FIRST: begin
          if (op_q == PTR_WRITE) begin
            finish = 1'b1;
          end else if (op_q == PTR_READ && !bad_q[0]) begin
            if (force_q) begin
              access_d[1] = write_access(line_b_q, '1);
              data_d[1] = data_q[0];
              repair_d = 1'b1;
              step_d = STEP_REWRITE;
            end else begin
              finish = 1'b1;
            end
          end else if (op_q == PTR_READ) begin
            access_d[1] = read_access(line_b_q);
            step_d = STEP_MIRROR;
          end else if (bad_q[0] && bad_q[1]) begin
            finish = 1'b1;
            lost_d = 1'b1;
          end else if (bad_q[0]) begin
            access_d[0] = write_access(line_a_q, '1);
            data_d[0] = data_q[1];
            a_from_b = 1'b1;
            repair_d = 1'b1;
            step_d = STEP_REWRITE;
          end else if (bad_q[1]) begin
            access_d[1] = write_access(line_b_q, '1);
            data_d[1] = data_q[0];
            repair_d = 1'b1;
            step_d = STEP_REWRITE;
          end else begin
            finish = 1'b1;
          end
        end
        STEP_MIRROR: begin
          if (bad_q[1]) begin
            finish = 1'b1;
            lost_d = 1'b1;
          end else begin
            access_d[0] = write_access(line_a_q, '1);
            data_d[0] = data_q[1];
            a_from_b = 1'b1;
            repair_d = 1'b1;
            step_d = STEP_REWRITE;
          end
        end
        default: begin
          finish = 1'b1;
        end
      endcase
    end

    // A new command. The op, address and mask of both copies follow the
    // command in every idle cycle, when nothing reads them, so that only the
    // pending bits and the data wait for the accept, which comes late.
    if (!busy_q) begin
      for (int copy = 0; copy < 2; copy++) begin
        access_d[copy].op   = cmd_access[copy].op;
        access_d[copy].addr = cmd_access[copy].addr;
        access_d[copy].mask = cmd_access[copy].mask;
      end
    end
    if (start) begin
      step_d = STEP_FIRST;
      bad_d  = '0;
      for (int copy = 0; copy < 2; copy++) begin
        access_d[copy].pending = cmd_access[copy].pending;
        access_d[copy].outstanding = 1'b0;
      end
      if (cmd_i.op == PTR_WRITE) begin
        data_d[0] = entry_line;
        data_d[1] = entry_line;
      end
    end
  end

  always_comb begin
    cmd_access = '0;
    case (cmd_i.op)
      PTR_WRITE: begin
        cmd_access[0] = write_access(cmd_i.line_a, entry_mask);
        cmd_access[1] = write_access(cmd_i.line_b, entry_mask);
      end
      PTR_READ_BOTH: begin
        cmd_access[0] = read_access(cmd_i.line_a);
        cmd_access[1] = read_access(cmd_i.line_b);
      end
      default: begin
        cmd_access[0] = read_access(cmd_i.line_a);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      step_q   <= STEP_FIRST;
      op_q     <= PTR_READ;
      rpt_q    <= 1'b0;
      force_q  <= 1'b0;
      line_a_q <= '0;
      line_b_q <= '0;
      access_q <= '0;
      bad_q    <= '0;
      done_o   <= 1'b0;
      lost_o   <= 1'b0;
      repair_o <= 1'b0;
    end else begin
      busy_q   <= start || (busy_q && !finish);
      step_q   <= step_d;
      access_q   <= access_d;
      bad_q    <= bad_d;
      done_o   <= finish;
      lost_o   <= lost_d;
      repair_o <= repair_d;
      if (start) begin
        op_q     <= cmd_i.op;
        rpt_q    <= cmd_i.rpt;
        force_q  <= cmd_i.force_b;
        line_a_q <= cmd_i.line_a;
        line_b_q <= cmd_i.line_b;
      end
    end
  end

  // Line data is not reset
  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  assign line_a_o = data_q[0];
  assign line_b_o = data_q[1];

  // The command's entry of line a as read, selected before the register so
  // that a lookup's decision starts from a flop. The entry is taken at the
  // start, and a line arrives at the earliest two cycles later.
  entry_idx_t entry_q;
  entry_t entry_a_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      entry_q <= cmd_i.entry;
    end
    if (rsp_valid_q && !rsp_index_q && access_q[0].op == META_RD) begin
      entry_a_q <= line_entry(rsp_data_q, entry_q);
    end else if (a_from_b) begin
      entry_a_q <= line_entry(data_q[1], entry_q);
    end
  end

  assign entry_a_o = entry_a_q;

  `RHM_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `RHM_ASSERT_KNOWN(req_valid_known, req_valid_o)
  `RHM_ASSERT_IMPLY(rsp_owned, rsp_valid_q, access_q[rsp_index_q].outstanding)
  `RHM_ASSERT_IMPLY(cmd_idle, cmd_valid_i && cmd_ready_o, !busy_q)
  `RHM_ASSERT_IMPLY(idle_quiet, !busy_q,
                    !access_q[0].pending && !access_q[0].outstanding &&
                    !access_q[1].pending && !access_q[1].outstanding && !rsp_valid_q)
  `RHM_ASSERT_IMPLY(entry_current, done_o && op_q != PTR_WRITE,
                    entry_a_o == line_entry(line_a_o, entry_q))
  `RHM_ASSERT_IMPLY(rsp_tag_range, rsp_valid_i && busy_q, rsp_i.ctag[META_CTAG_W-1:1] == '0)

endmodule
