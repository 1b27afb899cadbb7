// Cold-start writer of the pointer tables
//
// We write every line of the FPT rows, then of the RPT rows, in every bank
// with zeros, one row burst per row. Two row slots let one row's responses
// come back while the next row is sent. A line answered CRSP_TIMEOUT is
// written again in a later burst of its row, and a line that times out on
// every one of its COLD_TRIES writes is given up and reported.
`include "rhm_assert.svh"

module rhm_quar_cold
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input row_t table_base_i,

    input  logic start_i,
    output logic done_o,
    output logic loss_o,

    // Metadata client CLIENT_INIT
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output meta_creq_t req_o,
    input  logic       rsp_valid_i,
    input  meta_crsp_t rsp_i
);

  localparam int unsigned CTAGS = 1 << META_CTAG_W;
  localparam int unsigned FPT_ROWS = 2 * FPT_DRAM_ROWS;
  localparam int unsigned RPT_ROWS = 2 * RPT_DRAM_ROWS;
  localparam int unsigned PHASE_ROWS_W = clog2_min1(FPT_ROWS + 1);
  localparam int unsigned OUT_W = $clog2(CTAGS + 1);
  localparam int unsigned HIGH_W = COL_W - META_CTAG_W;
  localparam int unsigned TRY_W = clog2_min1(COLD_TRIES);

  typedef logic [META_CTAG_W-1:0] ctag_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [PHASE_ROWS_W-1:0] phase_row_t;
  typedef logic [OUT_W-1:0] out_t;
  typedef logic [TRY_W-1:0] try_t;
  typedef logic [LINES_PER_ROW-1:0] lines_t;

  // The lines to do and the failed lines of a slot also keep a flag per
  // block of lines, set while the block holds one
  localparam int unsigned BLOCK_LINES = 8;
  localparam int unsigned BLOCKS = LINES_PER_ROW / BLOCK_LINES;

  typedef logic [BLOCKS-1:0] blocks_t;

  function automatic blocks_t blocks_of(lines_t lines);
    for (int block = 0; block < BLOCKS; block++) begin
      blocks_of[block] = lines[block*BLOCK_LINES+:BLOCK_LINES] != '0;
    end
  endfunction

  // Phase 0 writes the FPT rows, phase 1 the RPT rows
  logic running_q;
  logic phase_q;
  phase_row_t next_row_q;
  bank_t next_bank_q;
  logic rows_done_q;
  logic last_row;

  assign last_row = next_bank_q == bank_t'(NUM_BANKS - 1) &&
      next_row_q == phase_row_t'((phase_q ? RPT_ROWS : FPT_ROWS) - 1);

  row_t next_dram_row;

  assign next_dram_row = table_base_i + row_t'(phase_q ? RPT_ROW_OFFSET : FPT_ROW_OFFSET) +
      row_t'(next_row_q);

  // Row slots, each with its DRAM row formed as it is taken
  logic [1:0] slot_valid_q;
  row_t [1:0] slot_row_q;
  bank_t [1:0] slot_bank_q;
  lines_t [1:0] failed_q;
  blocks_t [1:0] failed_blocks_q;
  logic [1:0] failed_clear_q;
  logic [1:0] failed_any_q;
  try_t [1:0] tries_q;
  out_t [1:0] out_q;

  // Burst in progress: lines still to load, and the request register
  logic burst_q;
  logic active_q;
  lines_t todo_q;
  blocks_t block_any_q;
  logic first_q;
  logic req_full_q;
  logic req_first_q;
  col_t req_col_q;

  // Outstanding lines by ctag
  logic [CTAGS-1:0] busy_q;
  logic [CTAGS-1:0] owner_q;
  high_t [CTAGS-1:0] high_q;

  // Responses
  logic answer;
  logic timeout;
  logic answer_slot;
  col_t answer_col;

  assign answer = rsp_valid_i && running_q;
  assign timeout = answer && rsp_i.status == CRSP_TIMEOUT;
  assign answer_slot = owner_q[rsp_i.ctag];
  assign answer_col = col_t'({high_q[rsp_i.ctag], rsp_i.ctag});

  // Send
  logic send;
  logic burst_end;
  logic [COL_W-1:0] pick;
  logic load;

  assign send = req_valid_o && req_ready_i;
  assign burst_end = send && block_any_q == '0;
  assign load = burst_q && block_any_q != '0 && (!req_full_q || send);

  // Lowest line to do, by a tree of pairs. Each node also carries whether the
  // ctag of its line is busy in the next state, which the request's valid
  // needs, so that this does not wait for the pick.
  localparam int unsigned PICK_LEVELS = $clog2(LINES_PER_ROW);

  logic [CTAGS-1:0] busy_d;
  logic pick_busy;
  logic [LINES_PER_ROW-1:0] node_any;
  col_t [LINES_PER_ROW-1:0] node_col;
  logic [LINES_PER_ROW-1:0] node_busy;

  always_comb begin
    for (int col = 0; col < LINES_PER_ROW; col++) begin
      node_any[col]  = todo_q[col];
      node_col[col]  = col_t'(col);
      node_busy[col] = busy_d[col%CTAGS];
    end
    for (int level = 0; level < PICK_LEVELS; level++) begin
      for (int node = 0; node < (LINES_PER_ROW >> (level + 1)); node++) begin
        if (node_any[2*node]) begin
          node_col[node]  = node_col[2*node];
          node_busy[node] = node_busy[2*node];
        end else begin
          node_col[node]  = node_col[2*node+1];
          node_busy[node] = node_busy[2*node+1];
        end
        node_any[node] = node_any[2*node] || node_any[2*node+1];
      end
    end
    pick = node_col[0];
    pick_busy = node_busy[0];
  end

  // The line picked is cleared from the lowest block that holds a line. The
  // block flags are registers, so each bit of the next todo_q depends on its
  // own block and the flags only. We avoid a prefix over the whole row because
  // synthesis builds it as a ripple chain of AND gates when it trades time
  // for area.
  lines_t  line_below;
  blocks_t block_below;
  blocks_t block_first;
  blocks_t block_more;
  lines_t  todo_rest;
  blocks_t block_rest;

  always_comb begin
    line_below = '0;
    for (int line = 0; line < LINES_PER_ROW; line++) begin
      for (int lower = line - line % BLOCK_LINES; lower < line; lower++) begin
        line_below[line] |= todo_q[lower];
      end
    end
    block_below = '0;
    for (int block = 1; block < BLOCKS; block++) begin
      block_below[block] = block_below[block-1] | block_any_q[block-1];
    end
    block_first = block_any_q & ~block_below;
    for (int block = 0; block < BLOCKS; block++) begin
      block_more[block] = (todo_q[block*BLOCK_LINES+:BLOCK_LINES] &
                           line_below[block*BLOCK_LINES+:BLOCK_LINES]) != '0;
      block_rest[block] = block_first[block] ? block_more[block] : block_any_q[block];
      for (int line = 0; line < BLOCK_LINES; line++) begin
        todo_rest[block*BLOCK_LINES+line] = todo_q[block*BLOCK_LINES+line] &&
            (line_below[block*BLOCK_LINES+line] || !block_first[block]);
      end
    end
  end

  // The request's valid and address leave rhm_quar from flops, because
  // rhm_meta loads its head register straight from them. The address is
  // formed when the request loads, and the valid from the next state of the
  // outstanding lines, so both equal what the current state would give.
  logic req_valid_q;
  line_addr_t req_addr_q;

  always_comb begin
    busy_d = busy_q;
    if (send) begin
      busy_d[ctag_t'(req_col_q)] = 1'b1;
    end
    if (answer) begin
      busy_d[rsp_i.ctag] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= load ? !pick_busy : req_full_q && !send && !busy_d[ctag_t'(req_col_q)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_addr_q <= line_addr_t'({slot_bank_q[active_q], slot_row_q[active_q], pick});
    end
  end

  assign req_valid_o = req_valid_q;

  always_comb begin
    req_o = '0;
    req_o.op = META_WR;
    req_o.addr = req_addr_q;
    req_o.mask = '1;
    req_o.ctag = ctag_t'(req_col_q);
    if (req_first_q) begin
      req_o.burst = (block_any_q == '0) ? BURST_NONE : BURST_FIRST;
    end else begin
      req_o.burst = (block_any_q == '0) ? BURST_LAST : BURST_NEXT;
    end
  end

  // A slot whose burst is sent and answered either ends or is tried again
  logic [1:0] settled;
  logic [1:0] slot_end;
  logic [1:0] slot_lost;
  logic [1:0] slot_retry;
  logic retry_pick;
  logic start_retry;
  logic start_row;
  logic free_pick;
  logic phase_end;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      settled[slot] = slot_valid_q[slot] && out_q[slot] == '0 && !(burst_q && active_q == slot[0]);
      slot_end[slot] = settled[slot] && (!failed_any_q[slot] ||
                                          tries_q[slot] == try_t'(COLD_TRIES - 1));
      slot_lost[slot] = settled[slot] && failed_any_q[slot] &&
          tries_q[slot] == try_t'(COLD_TRIES - 1);
      slot_retry[slot] = settled[slot] && failed_any_q[slot] &&
          tries_q[slot] != try_t'(COLD_TRIES - 1);
    end
  end

  assign retry_pick = !slot_retry[0];
  assign free_pick = slot_valid_q[0];
  assign start_retry = running_q && !burst_q && slot_retry != '0;
  assign start_row = running_q && !burst_q && slot_retry == '0 && !rows_done_q &&
      slot_valid_q != 2'b11;
  assign phase_end = running_q && rows_done_q && slot_valid_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q       <= 1'b0;
      phase_q         <= 1'b0;
      next_row_q      <= '0;
      next_bank_q     <= '0;
      rows_done_q     <= 1'b0;
      done_o          <= 1'b0;
      loss_o          <= 1'b0;
      slot_valid_q    <= '0;
      slot_row_q      <= '0;
      slot_bank_q     <= '0;
      failed_q        <= '0;
      failed_blocks_q <= '0;
      failed_clear_q  <= '0;
      failed_any_q    <= '0;
      tries_q         <= '0;
      out_q           <= '0;
      burst_q         <= 1'b0;
      active_q        <= 1'b0;
      todo_q          <= '0;
      block_any_q     <= '0;
      first_q         <= 1'b0;
      req_full_q      <= 1'b0;
      req_first_q     <= 1'b0;
      req_col_q       <= '0;
      busy_q          <= '0;
      owner_q         <= '0;
      high_q          <= '0;
    end else begin
      done_o <= phase_end && phase_q;
      loss_o <= slot_lost != '0;

      if (start_i) begin
        running_q <= 1'b1;
      end
      if (phase_end) begin
        next_row_q  <= '0;
        next_bank_q <= '0;
        rows_done_q <= 1'b0;
        phase_q     <= 1'b1;
        if (phase_q) begin
          running_q <= 1'b0;
        end
      end

      // Settled slots
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_end[slot]) begin
          slot_valid_q[slot] <= 1'b0;
          failed_any_q[slot] <= 1'b0;
        end
      end

      // Next burst: a retry of a slot's failed lines first, then a new row
      if (start_retry) begin
        burst_q                  <= 1'b1;
        first_q                  <= 1'b1;
        active_q                 <= retry_pick;
        todo_q                   <= failed_q[retry_pick];
        block_any_q              <= failed_blocks_q[retry_pick];
        failed_any_q[retry_pick] <= 1'b0;
        tries_q[retry_pick]      <= tries_q[retry_pick] + 1'b1;
      end else if (start_row) begin
        burst_q                 <= 1'b1;
        first_q                 <= 1'b1;
        active_q                <= free_pick;
        todo_q                  <= '1;
        block_any_q             <= '1;
        slot_valid_q[free_pick] <= 1'b1;
        slot_row_q[free_pick]   <= next_dram_row;
        slot_bank_q[free_pick]  <= next_bank_q;
        tries_q[free_pick]      <= '0;
        if (last_row) begin
          rows_done_q <= 1'b1;
        end else if (next_bank_q == bank_t'(NUM_BANKS - 1)) begin
          next_bank_q <= '0;
          next_row_q  <= next_row_q + 1'b1;
        end else begin
          next_bank_q <= next_bank_q + 1'b1;
        end
      end

      // Request register, filled in column order
      if (load) begin
        req_full_q  <= 1'b1;
        req_first_q <= first_q;
        req_col_q   <= pick;
        first_q     <= 1'b0;
        todo_q      <= todo_rest;
        block_any_q <= block_rest;
      end else if (send) begin
        req_full_q <= 1'b0;
      end
      if (burst_end) begin
        burst_q <= 1'b0;
      end

      // Outstanding lines, and the lines to write again
      if (send) begin
        busy_q[ctag_t'(req_col_q)]  <= 1'b1;
        owner_q[ctag_t'(req_col_q)] <= active_q;
        high_q[ctag_t'(req_col_q)]  <= high_t'(req_col_q >> META_CTAG_W);
      end
      if (answer) begin
        busy_q[rsp_i.ctag] <= 1'b0;
      end
      // A slot's failed lines are cleared in the cycle after it ends or
      // retries, from a register, because the clear drives every line flag
      // of the slot. Nothing of the slot is outstanding then, so no time-out
      // can meet the clear.
      for (int slot = 0; slot < 2; slot++) begin
        failed_clear_q[slot] <= slot_end[slot] || (start_retry && retry_pick == slot[0]);
        if (failed_clear_q[slot]) begin
          failed_q[slot]        <= '0;
          failed_blocks_q[slot] <= '0;
        end
      end
      if (timeout) begin
        failed_q[answer_slot][answer_col]                         <= 1'b1;
        failed_blocks_q[answer_slot][32'(answer_col)/BLOCK_LINES] <= 1'b1;
        failed_any_q[answer_slot]                                 <= 1'b1;
      end
      for (int slot = 0; slot < 2; slot++) begin
        out_q[slot] <= out_q[slot] + out_t'(send && active_q == slot[0]) -
            out_t'(answer && answer_slot == slot[0]);
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^rsp_i.data;

  `RHM_ASSERT_INIT(two_ctags_per_row, LINES_PER_ROW == 2 * CTAGS)
  `RHM_ASSERT_INIT(whole_blocks, LINES_PER_ROW % BLOCK_LINES == 0)
  `RHM_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `RHM_ASSERT_IMPLY(answer_outstanding, answer, busy_q[rsp_i.ctag])
  `RHM_ASSERT_IMPLY(answer_slot_valid, answer, slot_valid_q[answer_slot])
  `RHM_ASSERT_IMPLY(clear_not_answered, timeout, !failed_clear_q[answer_slot])
  `RHM_ASSERT_IMPLY(start_idle, start_i, !running_q)
  `RHM_ASSERT_IMPLY(send_in_burst, send, burst_q)
  `RHM_ASSERT(outstanding_in_ctags, 32'(out_q[0]) + 32'(out_q[1]) <= CTAGS)
  `RHM_ASSERT_IMPLY(todo_rest_picked, load, todo_rest == (todo_q & ~(lines_t'(1) << pick)))
  `RHM_ASSERT_IMPLY(block_rest_current, load, block_rest == blocks_of(todo_rest))
  `RHM_ASSERT(block_any_current, block_any_q == blocks_of(todo_q))
  `RHM_ASSERT(failed_blocks_0_current, failed_blocks_q[0] == blocks_of(failed_q[0]))
  `RHM_ASSERT(failed_blocks_1_current, failed_blocks_q[1] == blocks_of(failed_q[1]))
  `RHM_ASSERT(req_valid_current, req_valid_q == (req_full_q && !busy_q[ctag_t'(req_col_q)]))
  `RHM_ASSERT_IMPLY(
      req_addr_current, req_full_q,
      req_addr_q == line_addr_t'({slot_bank_q[active_q], slot_row_q[active_q], req_col_q}))

endmodule
