// Proof harness of the tracker: no row's estimate below its true count
//
// rhm_gct and rhm_rcc of one bank see free ACTs, decrements and epoch
// boundaries, and the cache's metadata port goes to a responder that keeps
// the RCT line and answers in any order after any delay. The harness counts
// the true ACTs of one watched row, which the proof picks freely, takes its
// estimate from the count events and initializations at the units' ports,
// and checks it whenever the tracker has settled.

module rhm_fv_tracker
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    // Quiet cycles before the tracker counts as settled
    parameter int unsigned SETTLE_CYCLES = 4,
    // Requests the responder holds at once
    parameter int unsigned META_SLOTS = 6,
    // ACTs, decrements and boundaries in one trace
    parameter int unsigned MAX_ACTS = 6,
    parameter int unsigned MAX_DECS = 2,
    parameter int unsigned MAX_BOUNDARIES = 2
) (
    input logic clk_i,

    // Environment choices
    input logic         boundary_req_i,
    input thr_t         thr_req_i,
    input row_t         table_base_i,
    input row_t         xor_mask_i,
    input row_t         watch_row_i,
    input logic         act_i,
    input src_e         act_src_i,
    input row_t         act_row_i,
    input logic         dec_gct_valid_i,
    input logic         dec_rcc_valid_i,
    input row_t         dec_row_i,
    input count_t       dec_amount_i,
    input logic         dec_previous_i,
    input logic         rcc_cnt_ready_i,
    input logic         gct_cnt_ready_i,
    input logic         meta_req_ready_i,
    input logic         meta_rsp_pick_i,
    input logic   [2:0] meta_rsp_slot_i
);

  localparam int unsigned NUM_ROWS = ROWS_PER_BANK;
  localparam int unsigned NUM_GROUPS = ROWS_PER_BANK / GROUP_ROWS;

  typedef logic [5:0] ghost_t;

  // Reset for the first two cycles
  logic [1:0] reset_count_q = 2'd0;
  logic rst_n;

  assign rst_n = reset_count_q == 2'd2;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  // Configuration: the table rows sit in the second group and the rows below
  // it are group rows. The registers keep the base aligned to TABLE_ROWS and
  // the swizzle's low bits on the low bits, so we take the identity
  // permutation with any XOR mask. Both are fixed from the start, and the
  // block is enabled three cycles after reset, after the two register stages
  // of the tracker's table neighbors (tracker specification, Exact rows).
  row_t table_base_q;
  row_t xor_mask_q;
  logic [1:0] enable_wait_q;
  logic enable_q;
  static_cfg_t cfg;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      table_base_q  <= table_base_i;
      xor_mask_q    <= xor_mask_i;
      enable_wait_q <= '0;
      enable_q      <= 1'b0;
    end else begin
      if (enable_wait_q != 2'd3) begin
        enable_wait_q <= enable_wait_q + 2'd1;
      end
      enable_q <= enable_wait_q == 2'd3;
    end
  end

  always_comb begin
    assume (table_base_q >= row_t'(GROUP_ROWS) && table_base_q % row_t'(TABLE_ROWS) == '0);
    cfg = '0;
    cfg.enable = enable_q;
    cfg.table_base = table_base_q;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
        cfg.swizzle[rank].perm[bit_pos] = bit_idx_t'(bit_pos);
      end
      cfg.swizzle[rank].xor_mask = xor_mask_q;
    end
  end

  function automatic logic is_table(input row_t row);
    return row >= table_base_q && 32'(row) < 32'(table_base_q) + TABLE_ROWS;
  endfunction

  // Exact rows: the table rows and the table's neighbors, the BLAST_MAX
  // physical rows on each side of the table's block that lie in the bank
  function automatic logic is_exact(input row_t row);
    int physical;
    int block;
    physical = 32'(row ^ xor_mask_q);
    block = 32'((table_base_q ^ xor_mask_q) & ~row_t'(TABLE_ROWS - 1));
    if (is_table(row)) begin
      return 1'b1;
    end
    for (int side = 1; side <= BLAST_MAX; side++) begin
      if (physical == block - side || physical == block + TABLE_ROWS - 1 + side) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Epochs and thresholds. Thresholds change only on the clock edge where
  // boundary is high, as the registers apply them.
  logic boundary_q;
  epoch_t epoch_q;
  thr_t thr_q;
  count_t t_h_prev_q;
  epoch_info_t epoch_info;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      boundary_q <= 1'b0;
      epoch_q    <= '0;
      thr_q      <= thr_req_i;
      t_h_prev_q <= '0;
    end else begin
      boundary_q <= boundary_req_i && !boundary_q;
      if (boundary_req_i && !boundary_q) begin
        epoch_q <= epoch_q + epoch_t'(1);
      end
      if (boundary_q) begin
        thr_q      <= thr_req_i;
        t_h_prev_q <= thr_q.t_h;
      end
    end
  end

  always_comb begin
    assume (thr_q.t_g >= count_t'(1) && thr_q.t_g < thr_q.t_h && thr_q.t_h <= count_t'(6));
    epoch_info = '0;
    epoch_info.epoch = epoch_q;
    epoch_info.boundary = boundary_q;
  end

  // Observed ACTs, at least two cycles apart
  logic act;
  logic act_q;
  obs_t obs;

  assign act = rst_n && enable_q && act_i;

  always_ff @(posedge clk_i) begin
    act_q <= act;
  end

  // Budget of each trace, which keeps the search on timing rather than on
  // long ACT patterns
  logic [3:0] acts_q;
  logic [3:0] decs_q;
  logic [3:0] boundaries_q;
  logic dec_take;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      acts_q       <= '0;
      decs_q       <= '0;
      boundaries_q <= '0;
    end else begin
      acts_q       <= acts_q + 4'(act);
      decs_q       <= decs_q + 4'(dec_take);
      boundaries_q <= boundaries_q + 4'(boundary_q);
    end
  end

  always_comb begin
    if (act) begin
      assume (acts_q < 4'(MAX_ACTS));
    end
    if (dec_gct_valid_i || dec_rcc_valid_i) begin
      assume (decs_q < 4'(MAX_DECS));
    end
    if (boundary_req_i) begin
      assume (boundaries_q < 4'(MAX_BOUNDARIES));
    end
  end

  always_comb begin
    assume (!(act && act_q));
    assume (act_src_i != src_e'(2'd3));
    obs = '0;
    obs.cmd = CMD_ACT;
    obs.src = act_src_i;
    obs.row = act_row_i;
  end

  // Design under proof
  logic rcc_op_valid;
  logic rcc_op_ready;
  rcc_op_t rcc_op;
  logic gct_cnt_valid;
  cnt_evt_t gct_cnt;
  logic gct_dec_ready;
  dec_t dec;
  evt_cnt_t fifo_meta;
  evt_cnt_t fifo_inj;
  logic fifo_hold;
  unres_t gct_unres;
  loss_vec_t gct_loss;
  err_vec_t gct_err;
  stat_vec_t gct_stat;

  logic rcc_cnt_valid;
  cnt_evt_t rcc_cnt;
  logic rcc_dec_ready;
  logic meta_req_valid;
  meta_creq_t meta_req;
  logic meta_rsp_valid;
  logic meta_rsp_ready;
  meta_crsp_t meta_rsp;
  unres_t rcc_unres;
  loss_vec_t rcc_loss;
  err_vec_t rcc_err;
  stat_vec_t rcc_stat;

  rhm_gct u_gct (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .obs_valid_i (act),
      .obs_i       (obs),
      .epoch_i     (epoch_info),
      .thr_i       (thr_q),
      .cfg_i       (cfg),
      .rcc_valid_o (rcc_op_valid),
      .rcc_ready_i (rcc_op_ready),
      .rcc_op_o    (rcc_op),
      .cnt_valid_o (gct_cnt_valid),
      .cnt_ready_i (gct_cnt_ready_i),
      .cnt_o       (gct_cnt),
      .dec_valid_i (dec_gct_valid_i),
      .dec_ready_o (gct_dec_ready),
      .dec_i       (dec),
      .fifo_meta_o (fifo_meta),
      .fifo_inj_o  (fifo_inj),
      .fifo_hold_o (fifo_hold),
      .unres_o     (gct_unres),
      .ram_inject_i('0),
      .loss_o      (gct_loss),
      .err_o       (gct_err),
      .stat_o      (gct_stat)
  );

  rhm_rcc u_rcc (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .epoch_i         (epoch_info),
      .thr_i           (thr_q),
      .cfg_i           (cfg),
      .op_valid_i      (rcc_op_valid),
      .op_ready_o      (rcc_op_ready),
      .op_i            (rcc_op),
      .cnt_valid_o     (rcc_cnt_valid),
      .cnt_ready_i     (rcc_cnt_ready_i),
      .cnt_o           (rcc_cnt),
      .dec_valid_i     (dec_rcc_valid_i),
      .dec_ready_o     (rcc_dec_ready),
      .dec_i           (dec),
      .meta_req_valid_o(meta_req_valid),
      .meta_req_ready_i(meta_req_ready_i),
      .meta_req_o      (meta_req),
      .meta_rsp_valid_i(meta_rsp_valid),
      .meta_rsp_ready_o(meta_rsp_ready),
      .meta_rsp_i      (meta_rsp),
      .unres_o         (rcc_unres),
      .ram_inject_i    ('0),
      .loss_o          (rcc_loss),
      .scrub_o         (),
      .err_o           (rcc_err),
      .stat_o          (rcc_stat)
  );

  // The scrubs must finish between boundaries, and the event FIFOs must not
  // overflow, which the credits of the full block ensure. Traces where
  // either unit reports a loss are left out.
  always_comb begin
    if (rst_n) begin
      assume (gct_loss == '0 && rcc_loss == '0);
    end
  end

  // Decrements: exact rows to the GCT, rows of a hot group to the cache, of
  // this epoch or the one before. The payload holds until it is taken.
  logic [NUM_GROUPS-1:0] hot_q;
  logic dec_hold_q;
  dec_t dec_q;

  always_comb begin
    dec = '0;
    dec.row = dec_row_i;
    dec.amount = dec_amount_i;
    dec.epoch = dec_previous_i ? epoch_q - epoch_t'(1) : epoch_q;
    assume (!(dec_gct_valid_i && dec_rcc_valid_i));
    if (dec_gct_valid_i) begin
      assume (rst_n && is_exact(dec_row_i));
    end
    if (dec_rcc_valid_i) begin
      assume (rst_n && !is_exact(dec_row_i) && hot_q[dec_row_i/GROUP_ROWS]);
    end
    if (dec_hold_q) begin
      assume (dec_gct_valid_i || dec_rcc_valid_i);
      assume (dec == dec_q);
    end
  end

  assign dec_take = (dec_gct_valid_i && gct_dec_ready) || (dec_rcc_valid_i && rcc_dec_ready);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      dec_hold_q <= 1'b0;
    end else begin
      dec_hold_q <= (dec_gct_valid_i || dec_rcc_valid_i) && !dec_take;
      dec_q      <= dec;
    end
  end

  // Metadata responder. It holds the count bytes of the bank's rows in the
  // one RCT line of the formal size, takes a request when it has room, and
  // answers any request it holds. A write lands when it is answered, and a
  // read returns the line as it is then.
  logic [NUM_ROWS-1:0][COUNT_W-1:0] line_q;
  logic [META_SLOTS-1:0] slot_valid_q;
  logic [META_CTAG_W-1:0] slot_tag_q[META_SLOTS];
  logic [META_SLOTS-1:0] slot_write_q;
  logic [NUM_ROWS-1:0][COUNT_W-1:0] slot_data_q[META_SLOTS];
  logic [NUM_ROWS-1:0] slot_mask_q[META_SLOTS];
  logic [2:0] free_slot;
  logic slot_free_any;
  logic req_take;
  logic rsp_wait_q;
  logic [2:0] rsp_slot_q;
  logic [2:0] rsp_slot;
  logic rsp_take;

  always_comb begin
    slot_free_any = 1'b0;
    free_slot = '0;
    for (int slot = META_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        slot_free_any = 1'b1;
        free_slot = 3'(slot);
      end
    end
  end

  assign req_take = rst_n && meta_req_valid && meta_req_ready_i && slot_free_any;
  assign rsp_slot = rsp_wait_q ? rsp_slot_q : meta_rsp_slot_i;
  assign meta_rsp_valid = rst_n && (rsp_wait_q || (meta_rsp_pick_i &&
      32'(meta_rsp_slot_i) < META_SLOTS && slot_valid_q[meta_rsp_slot_i]));
  assign rsp_take = meta_rsp_valid && meta_rsp_ready;

  always_comb begin
    meta_rsp = '0;
    meta_rsp.ctag = slot_tag_q[rsp_slot];
    meta_rsp.status = CRSP_OK;
    meta_rsp.data[NUM_ROWS*COUNT_W-1:0] = line_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      rsp_wait_q   <= 1'b0;
    end else begin
      rsp_wait_q <= meta_rsp_valid && !meta_rsp_ready;
      rsp_slot_q <= rsp_slot;
      if (rsp_take) begin
        slot_valid_q[rsp_slot] <= 1'b0;
        if (slot_write_q[rsp_slot]) begin
          for (int row = 0; row < NUM_ROWS; row++) begin
            if (slot_mask_q[rsp_slot][row]) begin
              line_q[row] <= slot_data_q[rsp_slot][row];
            end
          end
        end
      end
      if (req_take) begin
        slot_valid_q[free_slot] <= 1'b1;
        slot_tag_q[free_slot]   <= meta_req.ctag;
        slot_write_q[free_slot] <= meta_req.op == META_WR;
        slot_data_q[free_slot]  <= meta_req.data[NUM_ROWS*COUNT_W-1:0];
        slot_mask_q[free_slot]  <= meta_req.mask[NUM_ROWS-1:0];
      end
    end
  end

  // True counts of one watched row, any row the proof picks, and of its
  // group. An ACT belongs to the epoch in which the GCT counts it, two cycles
  // after it is seen. A decrement of the cache is applied there too, after
  // every ACT seen up to its handshake. The GCT issues its decrement in a
  // later free cycle, so an ACT seen up to DEC_WAIT cycles after the handshake
  // may come before it, and the true count takes the decrement after those
  // ACTs. The group total leaves out the exact rows, whose ACTs the GCT counts
  // on their own, and is never decremented.
  localparam int unsigned DEC_WAIT = 4;
  localparam int unsigned DEC_DELAY = 2 + DEC_WAIT;

  row_t watch_row_q;
  logic watch_exact;
  logic [1:0] act_delay_q;
  row_t act_row_delay_q[2];
  logic [DEC_DELAY-1:0] dec_valid_delay_q;
  logic [DEC_DELAY-1:0] dec_gct_delay_q;
  dec_t dec_delay_q[DEC_DELAY];
  ghost_t count_q;
  ghost_t count_prev_q;
  ghost_t count_next;
  ghost_t group_q;
  count_t group_t_g_q;
  logic act_count;
  row_t act_count_row;
  logic rcc_dec_count;
  dec_t rcc_dec_counted;
  logic gct_dec_count;
  dec_t gct_dec_counted;

  function automatic ghost_t decremented(input ghost_t count, input dec_t dec);
    return (count_t'(count) > dec.amount) ? ghost_t'(count_t'(count) - dec.amount) : '0;
  endfunction

  function automatic logic applies(input logic valid, input dec_t dec, input epoch_t epoch);
    return valid && dec.row == watch_row_q && dec.epoch == epoch;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_row_q <= watch_row_i;
    end
  end

  assign watch_exact = is_exact(watch_row_q);
  assign act_count = act_delay_q[1];
  assign act_count_row = act_row_delay_q[1];
  assign rcc_dec_count = dec_valid_delay_q[1] && !dec_gct_delay_q[1];
  assign rcc_dec_counted = dec_delay_q[1];
  assign gct_dec_count = dec_valid_delay_q[DEC_DELAY-1] && dec_gct_delay_q[DEC_DELAY-1];
  assign gct_dec_counted = dec_delay_q[DEC_DELAY-1];

  always_comb begin
    count_next = (boundary_q ? '0 : count_q) + ghost_t'(act_count && act_count_row == watch_row_q);
    if (applies(rcc_dec_count, rcc_dec_counted, epoch_q)) begin
      count_next = decremented(count_next, rcc_dec_counted);
    end
    if (applies(gct_dec_count, gct_dec_counted, epoch_q)) begin
      count_next = decremented(count_next, gct_dec_counted);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      act_delay_q       <= '0;
      dec_valid_delay_q <= '0;
      count_q           <= '0;
      count_prev_q      <= '0;
      group_q           <= '0;
    end else begin
      act_delay_q        <= {act_delay_q[0], act};
      act_row_delay_q[1] <= act_row_delay_q[0];
      act_row_delay_q[0] <= act_row_i;
      dec_valid_delay_q  <= {dec_valid_delay_q[DEC_DELAY-2:0], dec_take};
      dec_gct_delay_q    <= {dec_gct_delay_q[DEC_DELAY-2:0], dec_gct_valid_i};
      for (int stage = DEC_DELAY - 1; stage > 0; stage--) begin
        dec_delay_q[stage] <= dec_delay_q[stage-1];
      end
      dec_delay_q[0] <= dec;
      count_q <= count_next;
      group_q <= (boundary_q ? '0 : group_q) + ghost_t'(act_count && !is_exact(
          act_count_row
      ) && act_count_row / GROUP_ROWS == watch_row_q / GROUP_ROWS);
      if (act_count && !is_exact(
              act_count_row
          ) && act_count_row / GROUP_ROWS == watch_row_q / GROUP_ROWS) begin
        group_t_g_q <= thr_q.t_g;
      end

      // A decrement of the epoch before, which the tracker may have applied
      // just before the boundary, lowers its count there
      if (applies(rcc_dec_count, rcc_dec_counted, epoch_q - epoch_t'(1))) begin
        count_prev_q <= decremented(count_prev_q, rcc_dec_counted);
      end
      if (applies(gct_dec_count, gct_dec_counted, epoch_q - epoch_t'(1))) begin
        count_prev_q <= decremented(count_prev_q, gct_dec_counted);
      end
      if (boundary_q) begin
        count_prev_q <= count_q;
        if (applies(rcc_dec_count, rcc_dec_counted, epoch_q - epoch_t'(1))) begin
          count_prev_q <= decremented(count_q, rcc_dec_counted);
        end
        if (applies(gct_dec_count, gct_dec_counted, epoch_q - epoch_t'(1))) begin
          count_prev_q <= decremented(count_q, gct_dec_counted);
        end
      end
    end
  end

  // No row past the width of its true count
  always_comb begin
    if (act && act_row_i == watch_row_q) begin
      assume (count_q < ghost_t'(40));
    end
  end

  // Estimates from the ports. An exact row's estimate is the count of its last
  // event. A group becomes hot with the initialization of this epoch, which
  // sets every row of it, and a row's later events carry its count. The
  // estimate of the epoch before is the highest count reported for it since
  // the boundary, or its estimate at the boundary.
  count_t estimate_q;
  count_t reported_prev_q;
  logic   op_take;
  logic   init_take;

  assign op_take   = rcc_op_valid && rcc_op_ready;
  assign init_take = op_take && rcc_op.op == RCC_INIT && rcc_op.epoch_bit == epoch_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      hot_q           <= '0;
      estimate_q      <= '0;
      reported_prev_q <= '0;
    end else begin
      if (init_take && !hot_q[rcc_op.row/GROUP_ROWS]) begin
        hot_q[rcc_op.row/GROUP_ROWS] <= 1'b1;
        if (rcc_op.row / GROUP_ROWS == watch_row_q / GROUP_ROWS && !watch_exact) begin
          estimate_q <= rcc_op.init_value;
        end
      end
      if (rcc_cnt_valid && rcc_cnt_ready_i && rcc_cnt.row == watch_row_q) begin
        if (rcc_cnt.epoch == epoch_q) begin
          estimate_q <= rcc_cnt.count;
        end else if (rcc_cnt.count > reported_prev_q) begin
          reported_prev_q <= rcc_cnt.count;
        end
      end
      // An acknowledgement alone reports no count
      if (gct_cnt_valid && gct_cnt_ready_i && gct_cnt.row == watch_row_q && !gct_cnt.ack_only) begin
        if (gct_cnt.epoch == epoch_q) begin
          estimate_q <= gct_cnt.count;
        end else if (gct_cnt.count > reported_prev_q) begin
          reported_prev_q <= gct_cnt.count;
        end
      end
      // An event of the epoch just ended may be taken in the boundary cycle
      if (boundary_q) begin
        hot_q           <= '0;
        estimate_q      <= '0;
        reported_prev_q <= estimate_q;
        if (rcc_cnt_valid && rcc_cnt_ready_i && rcc_cnt.row == watch_row_q &&
            rcc_cnt.count > estimate_q) begin
          reported_prev_q <= rcc_cnt.count;
        end
        if (gct_cnt_valid && gct_cnt_ready_i && gct_cnt.row == watch_row_q &&
            !gct_cnt.ack_only && gct_cnt.count > estimate_q) begin
          reported_prev_q <= gct_cnt.count;
        end
      end
    end
  end

  // Settled: every ACT resolved and reported, nothing in flight, and no ACT,
  // decrement or boundary for a few cycles
  logic [3:0] quiet_q;
  logic settled;

  always_ff @(posedge clk_i) begin
    if (!rst_n || act || dec_take || boundary_q || dec_valid_delay_q != '0 ||
        act_delay_q != '0) begin
      quiet_q <= '0;
    end else if (quiet_q != 4'd15) begin
      quiet_q <= quiet_q + 4'd1;
    end
  end

  assign settled = rst_n && quiet_q >= 4'(SETTLE_CYCLES) && gct_unres == '0 &&
      rcc_unres == '0 && !rcc_op_valid && !gct_cnt_valid && !rcc_cnt_valid &&
      !meta_req_valid && slot_valid_q == '0 && !rsp_wait_q && gct_dec_ready;

  // Properties. A cold group's count is not seen at the ports, so for its
  // rows we check that the group turns hot no later than its true total
  // reaches the t_g of the ACT that brings it there. A group count that falls
  // behind the true total fails this at the ACT where it matters.
  logic estimate_ok;
  logic previous_ok;

  always_comb begin
    if (watch_exact || hot_q[watch_row_q/GROUP_ROWS]) begin
      estimate_ok = ghost_t'(estimate_q) >= count_q;
    end else begin
      estimate_ok = group_q == '0 || group_q < ghost_t'(group_t_g_q);
    end
    previous_ok = count_prev_q < ghost_t'(t_h_prev_q) || reported_prev_q >= t_h_prev_q;
  end

  always_comb begin
    if (settled) begin
      // Estimate of this epoch at or above the true count
      assert (estimate_ok);
      // A row that reached t_h in the epoch before was reported due in it
      assert (previous_ok);
    end
    if (rst_n) begin
      // Every metadata request goes to the bank's RCT line
      assert (!meta_req_valid || (meta_req.addr.row == table_base_q + row_t'(RCT_ROW_OFFSET) &&
                                  meta_req.addr.col == '0));
    end
  end

endmodule
