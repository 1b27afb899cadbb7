// Group-count table and table-row counters
//
// Each rank has its own pipeline (rhm_gct_rank) with 1R1W arrays, and this
// module routes ACTs and decrements to them and keeps the per-bank and
// per-rank tallies of ACTs in our custody. The seen state that fail-safe mode
// relies on is dropped whenever fail-safe is entered or we lose state
// ourselves.
`include "rhm_assert.svh"

module rhm_gct
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_ram_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic obs_valid_i,
    input obs_t obs_i,

    input epoch_info_t epoch_i,
    input thr_t        thr_i,
    input static_cfg_t cfg_i,

    output logic    [NUM_RANKS-1:0] rcc_valid_o,
    input  logic    [NUM_RANKS-1:0] rcc_ready_i,
    output rcc_op_t [NUM_RANKS-1:0] rcc_op_o,

    output logic     [NUM_RANKS-1:0] cnt_valid_o,
    input  logic     [NUM_RANKS-1:0] cnt_ready_i,
    output cnt_evt_t [NUM_RANKS-1:0] cnt_o,

    input  logic dec_valid_i,
    output logic dec_ready_o,
    input  dec_t dec_i,

    output evt_cnt_t [NUM_RANKS-1:0] fifo_meta_o,
    output evt_cnt_t [NUM_RANKS-1:0] fifo_inj_o,
    output evt_cnt_t [NUM_RANKS-1:0] fifo_inj_exact_o,
    output logic     [NUM_RANKS-1:0] fifo_hold_o,
    output unres_t   [NUM_BANKS-1:0] unres_o,

    input  ram_inject_t ram_inject_i,
    output loss_vec_t   loss_o,
    output err_vec_t    err_o,
    output stat_vec_t   stat_o
);

  // Ready only once out of reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Table window, held in flops for the issue stage
  row_t table_base_q;
  logic [ROW_W:0] table_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_base_q <= row_t'(TABLE_BASE_DEFAULT);
      table_end_q  <= (ROW_W + 1)'(TABLE_BASE_DEFAULT + TABLE_ROWS);
    end else begin
      table_base_q <= cfg_i.table_base;
      table_end_q  <= {1'b0, cfg_i.table_base} + (ROW_W + 1)'(TABLE_ROWS);
    end
  end

  // Table neighbors of each rank: the BLAST_MAX rows on each side of the
  // table's physical block, mapped back to logical rows. The swizzle keeps
  // the low TABLE_IDX_W physical bits on the low logical bits, so the block
  // starts at the table base's image with those bits cleared. Two register
  // stages, which settle long before the enable that follows a static write.
  typedef logic [ROW_W:0] wide_row_t;

  bit_idx_t [NUM_RANKS-1:0][ROW_W-1:0] inverse_q;
  row_t [NUM_RANKS-1:0] block_base_q;
  row_t [NUM_RANKS-1:0][NEIGHBOR_ROWS-1:0] neighbor_q;
  logic [NUM_RANKS-1:0][NEIGHBOR_ROWS-1:0] neighbor_valid_q;

  always_ff @(posedge clk_i) begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
        inverse_q[rank][cfg_i.swizzle[rank].perm[bit_pos]] <= bit_idx_t'(bit_pos);
      end
    end
  end

  // Reset to the neighbors of the reset configuration, which the registers
  // hold after the same reset, so that an ACT in the first cycle after reset
  // is already counted in the right entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        block_base_q[rank] <= row_t'(TABLE_BASE_DEFAULT);
        for (int side = 0; side < BLAST_MAX; side++) begin
          neighbor_q[rank][side] <= row_t'(TABLE_BASE_DEFAULT - side - 1);
          neighbor_valid_q[rank][side] <= TABLE_BASE_DEFAULT >= side + 1;
          neighbor_q[rank][BLAST_MAX+side] <= row_t'(TABLE_BASE_DEFAULT + TABLE_ROWS + side);
          neighbor_valid_q[rank][BLAST_MAX+side] <=
              TABLE_BASE_DEFAULT + TABLE_ROWS + side < ROWS_PER_BANK;
        end
      end
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        wide_row_t [NEIGHBOR_ROWS-1:0] candidate;
        block_base_q[rank] <= swizzle_to_physical(cfg_i.table_base, cfg_i.swizzle[rank]) &
            ~row_t'(TABLE_ROWS - 1);
        for (int side = 0; side < BLAST_MAX; side++) begin
          candidate[side] = {1'b0, block_base_q[rank]} - wide_row_t'(side + 1);
          candidate[BLAST_MAX+side] = {1'b0, block_base_q[rank]} + wide_row_t'(TABLE_ROWS + side);
        end
        for (int index = 0; index < NEIGHBOR_ROWS; index++) begin
          neighbor_valid_q[rank][index] <= !candidate[index][ROW_W];
          neighbor_q[rank][index] <= swizzle_to_logical(
            candidate[index][ROW_W-1:0], cfg_i.swizzle[rank].xor_mask, inverse_q[rank]
          );
        end
      end
    end
  end

  // ACT decode
  logic act;
  logic [NUM_RANKS-1:0] act_rank;

  assign act = obs_valid_i && (obs_i.cmd == CMD_ACT) && cfg_i.enable;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      act_rank[rank] = act && ((NUM_RANKS == 1) || (32'(obs_i.rank) == rank));
    end
  end

  // Decrement buffer, one entry
  logic dec_pending_q;
  dec_t dec_q;
  logic [NUM_RANKS-1:0] dec_rank_valid;
  logic [NUM_RANKS-1:0] dec_rank_ready;
  rank_t dec_rank;

  assign dec_ready_o = started_q && !dec_pending_q;
  assign dec_rank = dec_q.bank[BANK_W-1-:RANK_W];

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      dec_rank_valid[rank] = dec_pending_q && ((NUM_RANKS == 1) || (32'(dec_rank) == rank));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_pending_q <= 1'b0;
    end else if (dec_valid_i && dec_ready_o) begin
      dec_pending_q <= 1'b1;
    end else if (|dec_rank_ready) begin
      dec_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_i && dec_ready_o) begin
      dec_q <= dec_i;
    end
  end

  // Seen state is dropped at every fail-safe entry, at a cache loss while
  // already in fail-safe, and after our own overflow
  logic own_loss_q;
  logic own_flush_q;
  logic seen_flush;

  assign seen_flush = epoch_i.failsafe_entry || own_flush_q;

  // Rank pipelines
  logic   [NUM_RANKS-1:0] cold_done;
  rbank_t [NUM_RANKS-1:0] cold_bank;
  src_e   [NUM_RANKS-1:0] cold_src;
  logic   [NUM_RANKS-1:0] cold_exact;
  logic   [NUM_RANKS-1:0] act_exact;
  logic   [NUM_RANKS-1:0] table_done;
  rbank_t [NUM_RANKS-1:0] table_bank;
  src_e   [NUM_RANKS-1:0] table_src;
  logic   [NUM_RANKS-1:0] rcc_done;
  rbank_t [NUM_RANKS-1:0] rcc_bank;
  src_e   [NUM_RANKS-1:0] rcc_src;
  logic   [NUM_RANKS-1:0] parity_err;
  logic   [NUM_RANKS-1:0] corrected;
  logic   [NUM_RANKS-1:0] loss_local;
  logic   [NUM_RANKS-1:0] overflow;
  logic   [NUM_RANKS-1:0] rank_loss;
  logic   [NUM_RANKS-1:0] rank_flush;
  logic   [NUM_RANKS-1:0] hot_group;

  // Error injection of the three arrays
  ram_err_inject_t inject_group;
  ram_err_inject_t inject_table;
  ram_err_inject_t inject_seen;

  assign inject_group = '{
          multi: ram_inject_i.multi[RAMI_GCT],
          single: ram_inject_i.single[RAMI_GCT],
          bit_pos: ram_inject_i.bit_pos
      };
  assign inject_table = '{
          multi: ram_inject_i.multi[RAMI_TABLE],
          single: ram_inject_i.single[RAMI_TABLE],
          bit_pos: ram_inject_i.bit_pos
      };
  assign inject_seen = '{
          multi: ram_inject_i.multi[RAMI_SEEN],
          single: ram_inject_i.single[RAMI_SEEN],
          bit_pos: ram_inject_i.bit_pos
      };

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    rhm_gct_rank #(
        .RANK(rank)
    ) u_rank (
        .clk_i,
        .rst_ni,
        .act_valid_i   (act_rank[rank]),
        .act_src_i     (obs_i.src),
        .act_bank_i    (rbank_t'({obs_i.bg, obs_i.ba})),
        .act_row_i     (obs_i.row),
        .dec_valid_i   (dec_rank_valid[rank]),
        .dec_ready_o   (dec_rank_ready[rank]),
        .dec_i         (dec_q),
        .epoch_i,
        .thr_i,
        .table_base_i  (table_base_q),
        .table_end_i   (table_end_q),
        .neighbor_i    (neighbor_q[rank]),
        .neighbor_valid_i(neighbor_valid_q[rank]),
        .seen_flush_i  (seen_flush),
        .inject_group_i(inject_group),
        .inject_table_i(inject_table),
        .inject_seen_i (inject_seen),
        .rcc_valid_o   (rcc_valid_o[rank]),
        .rcc_ready_i   (rcc_ready_i[rank]),
        .rcc_op_o      (rcc_op_o[rank]),
        .cnt_valid_o   (cnt_valid_o[rank]),
        .cnt_ready_i   (cnt_ready_i[rank]),
        .cnt_o         (cnt_o[rank]),
        .fifo_hold_o   (fifo_hold_o[rank]),
        .act_exact_o   (act_exact[rank]),
        .cold_done_o   (cold_done[rank]),
        .cold_bank_o   (cold_bank[rank]),
        .cold_src_o    (cold_src[rank]),
        .cold_exact_o  (cold_exact[rank]),
        .table_done_o  (table_done[rank]),
        .table_bank_o  (table_bank[rank]),
        .table_src_o   (table_src[rank]),
        .rcc_done_o    (rcc_done[rank]),
        .rcc_bank_o    (rcc_bank[rank]),
        .rcc_src_o     (rcc_src[rank]),
        .parity_err_o  (parity_err[rank]),
        .corrected_o   (corrected[rank]),
        .loss_local_o  (loss_local[rank]),
        .overflow_o    (overflow[rank]),
        .loss_o        (rank_loss[rank]),
        .flush_o       (rank_flush[rank]),
        .hot_group_o   (hot_group[rank])
    );
  end

  // Unresolved ACTs per bank. The cache's done follows its ready, and the
  // table's done follows the queue's ready, which both come late, so the sums
  // are formed without them and they only pick one. The sums are kept apart,
  // or synthesis folds the pick back into the adder.
  unres_t [NUM_BANKS-1:0] unres_q;
  (* keep *)unres_t [NUM_BANKS-1:0] unres_stay;
  (* keep *)unres_t [NUM_BANKS-1:0] unres_less;
  (* keep *)unres_t [NUM_BANKS-1:0] unres_two_less;
  logic   [NUM_BANKS-1:0] rcc_bank_done;
  logic   [NUM_BANKS-1:0] table_bank_done;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int unsigned rank;
      rbank_t local_bank;
      unres_t base;
      rank = bank / BANKS_PER_RANK;
      local_bank = rbank_t'(bank % BANKS_PER_RANK);
      base = unres_q[bank] +
          unres_t'(act_rank[rank] && (rbank_t'({obs_i.bg, obs_i.ba}) == local_bank)) -
          unres_t'(cold_done[rank] && (cold_bank[rank] == local_bank));
      unres_stay[bank] = base;
      unres_less[bank] = base - unres_t'(1);
      unres_two_less[bank] = base - unres_t'(2);
      rcc_bank_done[bank] = rcc_done[rank] && (rcc_bank[rank] == local_bank);
      table_bank_done[bank] = table_done[rank] && (table_bank[rank] == local_bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unres_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (rcc_bank_done[bank] && table_bank_done[bank]) begin
          unres_q[bank] <= unres_two_less[bank];
        end else if (rcc_bank_done[bank] || table_bank_done[bank]) begin
          unres_q[bank] <= unres_less[bank];
        end else begin
          unres_q[bank] <= unres_stay[bank];
        end
      end
    end
  end

  assign unres_o = unres_q;

  // Own ACT sources in custody, counting the one on obs_i this cycle. Injected
  // ACTs to exact rows are also counted apart, since only those hold the
  // credits of table-row refreshes.
  evt_cnt_t [NUM_RANKS-1:0] meta_q;
  evt_cnt_t [NUM_RANKS-1:0] inj_q;
  evt_cnt_t [NUM_RANKS-1:0] inj_exact_q;
  logic [NUM_RANKS-1:0] inj_exact_in;
  logic [NUM_RANKS-1:0] inj_exact_out;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      inj_exact_in[rank] = act_rank[rank] && (obs_i.src == SRC_INJECT) && act_exact[rank];
      inj_exact_out[rank] = (table_done[rank] && (table_src[rank] == SRC_INJECT)) ||
          (cold_done[rank] && cold_exact[rank] && (cold_src[rank] == SRC_INJECT));
    end
  end

  function automatic evt_cnt_t leaving(input logic cold, input src_e cold_source, input logic tbl,
                                       input src_e tbl_source, input src_e source);
    return evt_cnt_t'(cold && (cold_source == source)) + evt_cnt_t'(tbl && (tbl_source == source));
  endfunction

  // The cache's done follows its ready, which comes late, so each tally is
  // formed without it, and the done only picks the value one less. The sums
  // are kept apart, or synthesis folds the pick back into the adder.
  (* keep *) evt_cnt_t [NUM_RANKS-1:0] meta_stay;
  (* keep *) evt_cnt_t [NUM_RANKS-1:0] meta_less;
  (* keep *) evt_cnt_t [NUM_RANKS-1:0] inj_stay;
  (* keep *) evt_cnt_t [NUM_RANKS-1:0] inj_less;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      meta_stay[rank] = meta_q[rank] + evt_cnt_t'(act_rank[rank] && (obs_i.src == SRC_META)) -
          leaving(cold_done[rank], cold_src[rank], table_done[rank], table_src[rank], SRC_META);
      meta_less[rank] = meta_stay[rank] - evt_cnt_t'(1);
      inj_stay[rank] = inj_q[rank] + evt_cnt_t'(act_rank[rank] && (obs_i.src == SRC_INJECT)) -
          leaving(cold_done[rank], cold_src[rank], table_done[rank], table_src[rank], SRC_INJECT);
      inj_less[rank] = inj_stay[rank] - evt_cnt_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
      inj_q  <= '0;
      inj_exact_q <= '0;
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        meta_q[rank] <= (rcc_done[rank] && rcc_src[rank] == SRC_META) ? meta_less[rank] :
            meta_stay[rank];
        inj_q[rank] <= (rcc_done[rank] && rcc_src[rank] == SRC_INJECT) ? inj_less[rank] :
            inj_stay[rank];
        inj_exact_q[rank] <= inj_exact_q[rank] + evt_cnt_t'(inj_exact_in[rank]) -
            evt_cnt_t'(inj_exact_out[rank]);
      end
    end
  end

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      fifo_meta_o[rank] = meta_q[rank] + evt_cnt_t'(act_rank[rank] && (obs_i.src == SRC_META));
      fifo_inj_o[rank]  = inj_q[rank] + evt_cnt_t'(act_rank[rank] && (obs_i.src == SRC_INJECT));
      fifo_inj_exact_o[rank] = inj_exact_q[rank] + evt_cnt_t'(inj_exact_in[rank]);
    end
  end

  // Reports
  logic act_q;
  logic hot_group_q;
  logic parity_err_q;
  logic corrected_q;
  logic loss_local_q;
  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
      hot_group_q <= 1'b0;
      parity_err_q <= 1'b0;
      corrected_q <= 1'b0;
      loss_local_q <= 1'b0;
      overflow_q <= 1'b0;
      own_loss_q <= 1'b0;
      own_flush_q <= 1'b0;
    end else begin
      act_q <= act;
      hot_group_q <= |hot_group;
      parity_err_q <= |parity_err;
      corrected_q <= |corrected;
      loss_local_q <= |loss_local;
      overflow_q <= |overflow;
      own_loss_q <= |rank_loss;
      own_flush_q <= |rank_flush;
    end
  end

  always_comb begin
    err_o = '0;
    err_o[ERR_GCT_PARITY] = parity_err_q;
    err_o[ERR_EVT_OVERFLOW] = overflow_q;
    stat_o = '0;
    stat_o[STAT_ACT] = act_q;
    stat_o[STAT_HOT_GROUP] = hot_group_q;
    stat_o[STAT_RAM_CORRECTED] = corrected_q;
    stat_o[STAT_LOSS_LOCAL] = loss_local_q;
    loss_o = '0;
    loss_o[LOSS_GCT] = own_loss_q;
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.fgr, cfg_i.refs_per_epoch, cfg_i.trefi, cfg_i.postpone_max,
                        cfg_i.meta_timeout, cfg_i.quar_base, ram_inject_i};

  // Invariants
  `RHM_ASSERT_KNOWN(ObsValidKnown, obs_valid_i)
  `RHM_ASSERT_KNOWN(DecValidKnown, dec_valid_i)
  `RHM_ASSERT_KNOWN(DecReadyKnown, dec_ready_o)
  `RHM_ASSERT_HANDSHAKE(DecHandshake, dec_valid_i, dec_ready_o, dec_i)
  `RHM_ASSERT_ONEHOT0(OneActPerCycle, act_rank)

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `RHM_ASSERT(UnresBelowMax, unres_q[bank] != '1)
  end

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank_check
    `RHM_ASSERT(MetaCreditsHeld, 32'(fifo_meta_o[rank]) <= META_CREDITS)
    `RHM_ASSERT(InjCreditsHeld, 32'(fifo_inj_o[rank]) <= INJ_RESERVE + TABLE_INJ_RESERVE)
    `RHM_ASSERT(InjExactWithin, fifo_inj_exact_o[rank] <= fifo_inj_o[rank])
  end

endmodule
