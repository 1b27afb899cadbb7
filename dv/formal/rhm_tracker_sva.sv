// No-underestimate property of the tracker proof, as concurrent assertions
// bound into rhm_top in the top-level testbench
//
// The checker counts the true ACTs of every row in the epoch in which the
// GCT counts them, applies each decrement after the ACTs seen up to its
// handshake, and takes each row's estimate from the count events and group
// initializations between the GCT, the row-count cache and the queue. The
// exact rows (table rows and the table's neighbors) take theirs from the
// GCT's events alone and stay out of the group totals. When a
// bank has settled it checks every row of the bank that changed since the
// last check. After an array or RCT line error, or any loss, it stands down
// until the second boundary, because the tracker then covers lost counts at
// t_h - 1 and the fail-safe mode rather than exactly.
module rhm_tracker_sva
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        obs_valid_i,
    input obs_t        obs_i,
    input epoch_info_t epoch_i,
    input thr_t        thr_i,
    input static_cfg_t cfg_i,

    input logic    [NUM_RANKS-1:0] op_valid_i,
    input logic    [NUM_RANKS-1:0] op_ready_i,
    input rcc_op_t [NUM_RANKS-1:0] op_i,

    input logic     [NUM_RANKS-1:0] gct_cnt_valid_i,
    input logic     [NUM_RANKS-1:0] gct_cnt_ready_i,
    input cnt_evt_t [NUM_RANKS-1:0] gct_cnt_i,
    input logic     [NUM_RANKS-1:0] rcc_cnt_valid_i,
    input logic     [NUM_RANKS-1:0] rcc_cnt_ready_i,
    input cnt_evt_t [NUM_RANKS-1:0] rcc_cnt_i,

    input logic dec_gct_valid_i,
    input logic dec_gct_ready_i,
    input dec_t dec_gct_i,
    input logic dec_rcc_valid_i,
    input logic dec_rcc_ready_i,
    input dec_t dec_rcc_i,

    input unres_t [NUM_BANKS-1:0] unres_gct_i,
    input unres_t [NUM_BANKS-1:0] unres_rcc_i,

    input err_vec_t  err_gct_i,
    input err_vec_t  err_rcc_i,
    input loss_vec_t loss_i
);

  typedef int unsigned index_t;

  function automatic index_t row_index(input bank_t bank, input row_t row);
    return index_t'(bank) * ROWS_PER_BANK + index_t'(row);
  endfunction

  function automatic index_t group_index(input index_t row);
    return row / GROUP_ROWS;
  endfunction

  function automatic logic is_table(input row_t row);
    return {1'b0, row} >= {1'b0, cfg_i.table_base} &&
        {1'b0, row} < {1'b0, cfg_i.table_base} + (ROW_W + 1)'(TABLE_ROWS);
  endfunction

  function automatic int unsigned physical_of(input row_t row, input swizzle_t swizzle);
    row_t physical;
    for (int bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
      physical[bit_pos] = (32'(swizzle.perm[bit_pos]) < ROW_W) ? row[swizzle.perm[bit_pos]] : 1'b0;
    end
    return int'(physical ^ swizzle.xor_mask);
  endfunction

  // Exact rows of a row index: the table rows and the table's neighbors in
  // the row's rank, BLAST_MAX physical rows on each side of the table's block
  function automatic logic is_exact(input index_t index);
    row_t row;
    swizzle_t swizzle;
    int physical;
    int block;
    row = row_t'(index % ROWS_PER_BANK);
    swizzle = cfg_i.swizzle[(index/ROWS_PER_BANK)/BANKS_PER_RANK];
    if (is_table(row)) begin
      return 1'b1;
    end
    physical = int'(physical_of(row, swizzle));
    block = int'(physical_of(cfg_i.table_base, swizzle)) & ~(TABLE_ROWS - 1);
    for (int side = 1; side <= BLAST_MAX; side++) begin
      if (physical == block - side || physical == block + int'(TABLE_ROWS) - 1 + side) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ACTs and decrements, two cycles late, where the GCT counts them
  logic [1:0] act_delay_q;
  index_t act_delay_row_q[2];
  localparam int unsigned DEC_WAIT = 4;
  localparam int unsigned GCT_DEC_DELAY = 2 + DEC_WAIT;

  logic [1:0] rcc_dec_delay_q;
  dec_t rcc_dec_delay_q_dec[2];
  logic [GCT_DEC_DELAY-1:0] gct_dec_delay_q;
  dec_t gct_dec_delay_q_dec[GCT_DEC_DELAY];


  // True counts, estimates and hot groups of this epoch and the one before
  int unsigned count_q[index_t];
  int unsigned count_prev_q[index_t];
  int unsigned group_q[index_t];
  int unsigned estimate_q[index_t];
  int unsigned reported_prev_q[index_t];
  bit hot_q[index_t];

  // Rows changed since their last check, kept per bank so that a cycle
  // walks only the rows of the banks that have settled
  bit dirty_q[NUM_BANKS][index_t];
  count_t t_h_prev_q;

  // Stand-down after errors, until the second boundary
  logic [1:0] excused_q;
  logic trouble;

  assign trouble = err_gct_i[ERR_GCT_PARITY] || err_gct_i[ERR_EVT_OVERFLOW] ||
      err_rcc_i[ERR_RCC_PARITY] || err_rcc_i[ERR_RCT_LINE] || loss_i != '0;

  // Quiet cycles per bank
  int unsigned quiet_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] settled;
  logic violation_q;
  logic previous_violation_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      settled[bank] = quiet_q[bank] >= SETTLE_CYCLES && unres_gct_i[bank] == '0 &&
          unres_rcc_i[bank] == '0;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if ((gct_cnt_valid_i[rank] && gct_cnt_i[rank].bank == bank_t'(bank)) ||
            (rcc_cnt_valid_i[rank] && rcc_cnt_i[rank].bank == bank_t'(bank)) ||
            (op_valid_i[rank] && bank_t'({rank_t'(rank), op_i[rank].bank}) == bank_t'(bank))) begin
          settled[bank] = 1'b0;
        end
      end
    end
  end

  function automatic logic row_ok(input index_t row);
    int unsigned truth;
    truth = count_q.exists(row) ? count_q[row] : 0;
    if (is_exact(row) || hot_q.exists(group_index(row))) begin
      return (estimate_q.exists(row) ? estimate_q[row] : 0) >= truth;
    end
    return (group_q.exists(group_index(row)) ? group_q[group_index(row)] : 0) < thr_i.t_g;
  endfunction

  function automatic void mark_dirty(input index_t row);
    dirty_q[row/ROWS_PER_BANK][row] = 1'b1;
  endfunction

  // A decrement takes min(amount, count) off the true count of its epoch
  task automatic apply_decrement(input dec_t dec);
    index_t row;
    row = row_index(dec.bank, dec.row);
    if (dec.epoch == epoch_i.epoch && count_q.exists(row)) begin
      count_q[row] = (count_q[row] > int'(dec.amount)) ? count_q[row] - int'(dec.amount) : 0;
    end
    if (dec.epoch == epoch_i.epoch - epoch_t'(1) && count_prev_q.exists(row)) begin
      count_prev_q[row] = (count_prev_q[row] > int'(dec.amount)) ?
          count_prev_q[row] - int'(dec.amount) : 0;
    end
    mark_dirty(row);
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_delay_q <= '0;
      rcc_dec_delay_q <= '0;
      gct_dec_delay_q <= '0;
      excused_q <= '0;
      violation_q <= 1'b0;
      previous_violation_q <= 1'b0;
      t_h_prev_q <= '0;
      count_q.delete();
      count_prev_q.delete();
      group_q.delete();
      estimate_q.delete();
      reported_prev_q.delete();
      hot_q.delete();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        dirty_q[bank].delete();
        quiet_q[bank] <= 0;
      end
    end else begin
      violation_q <= 1'b0;
      previous_violation_q <= 1'b0;

      // Boundary: the epoch just ended becomes the one before, whose rows
      // at t_h must have been reported due by now
      if (epoch_i.boundary) begin
        if (excused_q == '0) begin
          foreach (count_prev_q[row]) begin
            if (count_prev_q[row] >= t_h_prev_q && (!reported_prev_q.exists(
                    row
                ) || reported_prev_q[row] < t_h_prev_q)) begin
              previous_violation_q <= 1'b1;
            end
          end
        end
        count_prev_q = count_q;
        reported_prev_q = estimate_q;
        count_q.delete();
        group_q.delete();
        estimate_q.delete();
        hot_q.delete();
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          dirty_q[bank].delete();
        end
        t_h_prev_q <= thr_i.t_h;
        excused_q  <= excused_q >> 1;
      end

      // ACT and decrement counted now
      if (act_delay_q[1]) begin
        index_t row;
        row = act_delay_row_q[1];
        count_q[row] = (count_q.exists(row) ? count_q[row] : 0) + 1;
        if (!is_exact(row)) begin
          group_q[group_index(row)] = (group_q.exists(group_index(row)) ?
                                       group_q[group_index(row)] : 0) + 1;
        end
        mark_dirty(row);
      end
      // A cache decrement comes after the ACTs seen up to its handshake, a
      // GCT decrement after those seen up to DEC_WAIT cycles later, because
      // it waits in the GCT for a free cycle
      if (rcc_dec_delay_q[1]) begin
        apply_decrement(rcc_dec_delay_q_dec[1]);
      end
      if (gct_dec_delay_q[GCT_DEC_DELAY-1]) begin
        apply_decrement(gct_dec_delay_q_dec[GCT_DEC_DELAY-1]);
      end

      // Estimates from initializations and events
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if (op_valid_i[rank] && op_ready_i[rank] && op_i[rank].op == RCC_INIT &&
            op_i[rank].epoch_bit == epoch_i.epoch[0]) begin
          index_t first;
          first = row_index(bank_t'({rank_t'(rank), op_i[rank].bank}), op_i[rank].row);
          first = first - first % GROUP_ROWS;
          if (!hot_q.exists(group_index(first))) begin
            hot_q[group_index(first)] = 1'b1;
            for (int offset = 0; offset < GROUP_ROWS; offset++) begin
              if (!is_exact(first + offset)) begin
                estimate_q[first+offset] = int'(op_i[rank].init_value);
                mark_dirty(first + offset);
              end
            end
          end
        end
        if (gct_cnt_valid_i[rank] && gct_cnt_ready_i[rank] && !gct_cnt_i[rank].ack_only) begin
          index_t row;
          row = row_index(gct_cnt_i[rank].bank, gct_cnt_i[rank].row);
          if (gct_cnt_i[rank].epoch == epoch_i.epoch) begin
            estimate_q[row] = int'(gct_cnt_i[rank].count);
            mark_dirty(row);
          end else if (!reported_prev_q.exists(
                  row
              ) || gct_cnt_i[rank].count > reported_prev_q[row]) begin
            reported_prev_q[row] = gct_cnt_i[rank].count;
          end
        end
        if (rcc_cnt_valid_i[rank] && rcc_cnt_ready_i[rank]) begin
          index_t row;
          row = row_index(rcc_cnt_i[rank].bank, rcc_cnt_i[rank].row);
          if (rcc_cnt_i[rank].epoch == epoch_i.epoch) begin
            estimate_q[row] = int'(rcc_cnt_i[rank].count);
            mark_dirty(row);
          end else if (!reported_prev_q.exists(
                  row
              ) || rcc_cnt_i[rank].count > reported_prev_q[row]) begin
            reported_prev_q[row] = rcc_cnt_i[rank].count;
          end
        end
      end

      // Rows of settled banks that changed since their last check
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (settled[bank]) begin
          if (excused_q == '0) begin
            foreach (dirty_q[bank][row]) begin
              if (!row_ok(row)) begin
                violation_q <= 1'b1;
              end
            end
          end
          dirty_q[bank].delete();
        end
      end

      if (trouble) begin
        excused_q <= 2'b11;
      end

      // Pipelines and quiet counts
      act_delay_q <= {act_delay_q[0], obs_valid_i && obs_i.cmd == CMD_ACT && cfg_i.enable};
      act_delay_row_q[1] <= act_delay_row_q[0];
      act_delay_row_q[0] <= row_index(bank_of(obs_i.rank, obs_i.bg, obs_i.ba), obs_i.row);
      rcc_dec_delay_q <= {rcc_dec_delay_q[0], dec_rcc_valid_i && dec_rcc_ready_i};
      rcc_dec_delay_q_dec[1] <= rcc_dec_delay_q_dec[0];
      rcc_dec_delay_q_dec[0] <= dec_rcc_i;
      gct_dec_delay_q <= {gct_dec_delay_q[GCT_DEC_DELAY-2:0], dec_gct_valid_i && dec_gct_ready_i};
      for (int stage = GCT_DEC_DELAY - 1; stage > 0; stage--) begin
        gct_dec_delay_q_dec[stage] <= gct_dec_delay_q_dec[stage-1];
      end
      gct_dec_delay_q_dec[0] <= dec_gct_i;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if ((obs_valid_i && obs_i.cmd == CMD_ACT && bank_of(
                obs_i.rank, obs_i.bg, obs_i.ba
            ) == bank_t'(bank)) || (dec_gct_valid_i && dec_gct_ready_i && dec_gct_i.bank == bank_t'(
                                    bank)) || (dec_rcc_valid_i && dec_rcc_ready_i && dec_rcc_i.bank
                                               == bank_t'(bank)) || epoch_i.boundary) begin
          quiet_q[bank] <= 0;
        end else begin
          quiet_q[bank] <= quiet_q[bank] + 1;
        end
      end
    end
  end

  TrackerEstimateNotBelowTrue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !violation_q)
  else $error("%m: a settled row's estimate is below its true count");

  TrackerPreviousEpochReported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !previous_violation_q)
  else $error("%m: a row that reached t_h in the epoch before was not reported due");

endmodule
