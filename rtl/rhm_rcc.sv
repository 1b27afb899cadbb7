// Row-count cache
//
// Per-row counts of hot groups are cached per rank in set-associative way RAMs,
// with RCT lines read and written through rhm_meta. Each rank has its own
// pipeline, miss entries and write slots. This level routes decrements to their
// rank, takes turns among the ranks' reads and writes for the one request
// register, and holds each response until its rank has used it.
`include "rhm_assert.svh"

module rhm_rcc
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input epoch_info_t epoch_i,
    input thr_t        thr_i,
    input static_cfg_t cfg_i,

    // GCT ops, one stream per rank
    input  logic    [NUM_RANKS-1:0] op_valid_i,
    output logic    [NUM_RANKS-1:0] op_ready_o,
    input  rcc_op_t [NUM_RANKS-1:0] op_i,

    // Count events, one stream per rank
    output logic     [NUM_RANKS-1:0] cnt_valid_o,
    input  logic     [NUM_RANKS-1:0] cnt_ready_i,
    output cnt_evt_t [NUM_RANKS-1:0] cnt_o,

    // Decrements
    input  logic dec_valid_i,
    output logic dec_ready_o,
    input  dec_t dec_i,

    // Metadata client port
    output logic       meta_req_valid_o,
    input  logic       meta_req_ready_i,
    output meta_creq_t meta_req_o,
    input  logic       meta_rsp_valid_i,
    output logic       meta_rsp_ready_o,
    input  meta_crsp_t meta_rsp_i,

    // Unresolved ACTs per bank
    output unres_t [NUM_BANKS-1:0] unres_o,

    input  ram_inject_t ram_inject_i,
    output loss_vec_t   loss_o,
    output logic        scrub_o,
    output err_vec_t    err_o,
    output stat_vec_t   stat_o
);

  localparam int unsigned NUM_SRC = 2 * NUM_RANKS;
  localparam int unsigned RCT_COL_SHIFT = RCT_DRAM_ROW_SHIFT - BYTE_W;

  // Per-rank signals
  logic [NUM_RANKS-1:0] dec_valid;
  logic [NUM_RANKS-1:0] dec_ready;
  logic [NUM_RANKS-1:0] rd_valid;
  miss_idx_t [NUM_RANKS-1:0] rd_idx;
  rcc_line_t [NUM_RANKS-1:0] rd_line;
  logic [NUM_RANKS-1:0] rd_take;
  logic [NUM_RANKS-1:0] wr_valid;
  slot_idx_t [NUM_RANKS-1:0] wr_idx;
  rcc_line_t [NUM_RANKS-1:0] wr_line;
  logic [NUM_RANKS-1:0][LINE_BITS-1:0] wr_data;
  byte_mask_t [NUM_RANKS-1:0] wr_mask;
  logic [NUM_RANKS-1:0] wr_take;
  logic [NUM_RANKS-1:0] rsp_valid;
  logic [NUM_RANKS-1:0] rsp_done;
  logic [NUM_RANKS-1:0] stat_hit;
  logic [NUM_RANKS-1:0] stat_miss;
  logic [NUM_RANKS-1:0] err_parity;
  logic [NUM_RANKS-1:0] corrected;
  logic [NUM_RANKS-1:0] loss_local;
  logic [NUM_RANKS-1:0] loss;
  logic [NUM_RANKS-1:0] scrub;

  // Only the table base and the cache's own injection class are used here
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, ram_inject_i};

  // The cache sees the epoch and the thresholds one cycle late, which keeps
  // the boundary off its longest paths. No operation of the new epoch can
  // reach S2 in that cycle, because the GCT counts its ACT first.
  epoch_info_t epoch_q;
  thr_t thr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      thr_q   <= '0;
    end else begin
      epoch_q <= epoch_i;
      thr_q   <= thr_i;
    end
  end

  // Decrements go to the rank in the bank index
  rank_t dec_rank;

  assign dec_rank = dec_i.bank[BANK_W-1-:RANK_W];
  always_comb begin
    dec_ready_o = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      dec_valid[r] = dec_valid_i && (32'(dec_rank) == r);
      if (32'(dec_rank) == r) begin
        dec_ready_o = dec_ready[r];
      end
    end
  end

  // Held response
  logic rsp_valid_q;
  meta_crsp_t rsp_q;
  logic rsp_write;
  rank_t rsp_rank;
  logic [CTAG_IDX_W-1:0] rsp_idx;
  logic rsp_bad;
  logic rsp_release;
  logic [META_TAGS-1:0] outstanding_q;
  logic rsp_take;
  logic rsp_known_d;
  logic rsp_known_q;
  logic offer_wait_q;
  logic offer_known_q;

  assign rsp_write = rsp_q.ctag[CTAG_IDX_W+RANK_W];
  assign rsp_rank = rank_t'(rsp_q.ctag[CTAG_IDX_W+:RANK_W]);
  assign rsp_idx = rsp_q.ctag[CTAG_IDX_W-1:0];
  assign rsp_bad = !(rsp_q.status inside {CRSP_OK, CRSP_CORRECTED});

  // A response is matched to the requests outstanding in the first cycle it is
  // offered, and the match is kept while it waits for ready. A later look would
  // take a stray response for the answer to a request with the same tag
  // accepted in between.
  assign rsp_take = meta_rsp_valid_i && meta_rsp_ready_o;
  assign rsp_known_d = offer_wait_q ? offer_known_q :
      outstanding_q[meta_rsp_i.ctag] && (32'(meta_rsp_i.ctag[CTAG_IDX_W+:RANK_W]) < NUM_RANKS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_wait_q  <= 1'b0;
      offer_known_q <= 1'b0;
    end else begin
      offer_wait_q  <= meta_rsp_valid_i && !meta_rsp_ready_o;
      offer_known_q <= rsp_known_d;
    end
  end

  always_comb begin
    rsp_release = rsp_valid_q && !rsp_known_q;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rsp_valid[r] = rsp_valid_q && rsp_known_q && (32'(rsp_rank) == r);
      if (rsp_valid[r] && rsp_done[r]) begin
        rsp_release = 1'b1;
      end
    end
  end

  // Ready is low in reset and while a response is held
  logic running_q;

  assign meta_rsp_ready_o = running_q && !rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // The line error pulses in the first cycle a failed response is held
  logic rsp_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_first_q <= 1'b0;
    end else begin
      rsp_first_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_known_q <= 1'b0;
    end else if (rsp_take) begin
      rsp_valid_q <= 1'b1;
      rsp_known_q <= rsp_known_d;
    end else if (rsp_release) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      rsp_q <= meta_rsp_i;
    end
  end

  // Rank pipelines
  rhm_ram_pkg::ram_err_inject_t rank_inject;

  assign rank_inject = '{
          multi: ram_inject_i.multi[RAMI_RCC],
          single: ram_inject_i.single[RAMI_RCC],
          bit_pos: ram_inject_i.bit_pos
      };

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    rhm_rcc_rank #(
        .RANK(r)
    ) u_rank (
        .clk_i,
        .rst_ni,
        .epoch_i     (epoch_q),
        .thr_i       (thr_q),
        .ram_inject_i(rank_inject),
        .op_valid_i  (op_valid_i[r]),
        .op_ready_o  (op_ready_o[r]),
        .op_i        (op_i[r]),
        .dec_valid_i (dec_valid[r]),
        .dec_ready_o (dec_ready[r]),
        .dec_i,
        .cnt_valid_o (cnt_valid_o[r]),
        .cnt_ready_i (cnt_ready_i[r]),
        .cnt_o       (cnt_o[r]),
        .rd_valid_o  (rd_valid[r]),
        .rd_idx_o    (rd_idx[r]),
        .rd_line_o   (rd_line[r]),
        .rd_take_i   (rd_take[r]),
        .wr_valid_o  (wr_valid[r]),
        .wr_idx_o    (wr_idx[r]),
        .wr_line_o   (wr_line[r]),
        .wr_data_o   (wr_data[r]),
        .wr_mask_o   (wr_mask[r]),
        .wr_take_i   (wr_take[r]),
        .rsp_valid_i (rsp_valid[r]),
        .rsp_write_i (rsp_write),
        .rsp_idx_i   (rsp_idx),
        .rsp_bad_i   (rsp_bad),
        .rsp_data_i  (rsp_q.data),
        .rsp_done_o  (rsp_done[r]),
        .unres_o     (unres_o[r*BANKS_PER_RANK+:BANKS_PER_RANK]),
        .stat_hit_o  (stat_hit[r]),
        .stat_miss_o (stat_miss[r]),
        .err_parity_o(err_parity[r]),
        .corrected_o (corrected[r]),
        .local_o     (loss_local[r]),
        .loss_o      (loss[r]),
        .scrub_o     (scrub[r])
    );
  end

  // Request queue: reads and writes of both ranks in round-robin order. Two
  // entries with a registered ready keep meta_req_ready_i away from the miss
  // entries and write slots that a pick frees.
  localparam int unsigned REQ_DEPTH = 2;

  logic req_room;
  logic req_send;
  logic [1:0] req_used;
  logic unused_req_used;

  assign unused_req_used = ^req_used;
  (* keep *) logic [NUM_SRC-1:0] turn_q;
  (* keep *) logic [NUM_SRC-1:0] turn_req_q;
  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0] grant;
  logic [NUM_SRC-1:0] grant_req;
  logic pick_valid;
  logic req_load;
  rank_t pick_rank;
  logic pick_write;
  rcc_line_t pick_line;
  row_t pick_row;
  meta_creq_t pick_req;

  // Source 2r is the reads of rank r, 2r+1 its writes. The source whose turn
  // it is, kept one-hot, goes first, then the ones after it in order. The
  // takes reach the miss entries and write slots late in the cycle, so they
  // get a grant of their own, from their own copy of the turn. The grant
  // that selects the wide request would otherwise be joined with it and
  // load it.
  function automatic logic [NUM_SRC-1:0] rotate_grant(input logic [NUM_SRC-1:0] valid,
                                                      input logic [NUM_SRC-1:0] turn);
    logic [NUM_SRC-1:0] granted;
    for (int s = 0; s < NUM_SRC; s++) begin
      granted[s] = 1'b0;
      for (int k = 0; k < NUM_SRC; k++) begin
        logic idle_before;
        idle_before = 1'b1;
        for (int j = 0; j < NUM_SRC; j++) begin
          if ((j - k + NUM_SRC) % NUM_SRC < (s - k + NUM_SRC) % NUM_SRC) begin
            idle_before &= !valid[j];
          end
        end
        granted[s] |= turn[k] && idle_before;
      end
      granted[s] &= valid[s];
    end
    return granted;
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      src_valid[2*r]   = rd_valid[r];
      src_valid[2*r+1] = wr_valid[r];
    end
    pick_valid = src_valid != '0;
    grant = rotate_grant(src_valid, turn_q);
    grant_req = rotate_grant(src_valid, turn_req_q);
  end

  // RCT row of each source's line, worked out beside the pick rather than
  // behind it
  row_t [NUM_SRC-1:0] src_row;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      src_row[2*r] = cfg_i.table_base + row_t'(RCT_ROW_OFFSET) +
          row_t'(32'(rd_line[r].lrow) >> RCT_COL_SHIFT);
      src_row[2*r+1] = cfg_i.table_base + row_t'(RCT_ROW_OFFSET) +
          row_t'(32'(wr_line[r].lrow) >> RCT_COL_SHIFT);
    end
  end

  assign req_load = pick_valid && req_room;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rd_take[r] = req_room && grant[2*r];
      wr_take[r] = req_room && grant[2*r+1];
    end
  end

  // Request of the granted source
  always_comb begin
    pick_req = '0;
    pick_rank = '0;
    pick_write = 1'b0;
    pick_line = '0;
    pick_row = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (grant_req[2*r]) begin
        pick_rank = rank_t'(r);
        pick_line = rd_line[r];
        pick_row = src_row[2*r];
        pick_req.ctag[CTAG_IDX_W-1:0] = CTAG_IDX_W'(rd_idx[r]);
      end
      if (grant_req[2*r+1]) begin
        pick_rank = rank_t'(r);
        pick_write = 1'b1;
        pick_line = wr_line[r];
        pick_row = src_row[2*r+1];
        pick_req.data = wr_data[r];
        pick_req.mask = wr_mask[r];
        pick_req.ctag[CTAG_IDX_W-1:0] = CTAG_IDX_W'(wr_idx[r]);
      end
    end

    // RCT address of a line
    pick_req.op = pick_write ? META_WR : META_RD;
    pick_req.addr.rank = pick_rank;
    pick_req.addr.bg = pick_line.bank[RBANK_W-1-:BG_W];
    pick_req.addr.ba = pick_line.bank[BA_W-1:0];
    pick_req.addr.row = pick_row;
    pick_req.addr.col = col_t'(pick_line.lrow);
    pick_req.poison = 1'b0;
    pick_req.burst = BURST_NONE;
    pick_req.ctag[CTAG_IDX_W+:RANK_W] = pick_rank;
    pick_req.ctag[CTAG_IDX_W+RANK_W] = pick_write;
  end

  rhm_fifo #(
      .WIDTH($bits(meta_creq_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .in_valid_i (req_load),
      .in_ready_o (req_room),
      .in_data_i  (pick_req),
      .out_valid_o(meta_req_valid_o),
      .out_ready_i(meta_req_ready_i),
      .out_data_o (meta_req_o),
      .count_o    (req_used)
  );

  assign req_send = meta_req_valid_o && meta_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= NUM_SRC'(1);
      turn_req_q <= NUM_SRC'(1);
      outstanding_q <= '0;
    end else begin
      if (req_load) begin
        turn_q <= {grant[NUM_SRC-2:0], grant[NUM_SRC-1]};
        turn_req_q <= {grant[NUM_SRC-2:0], grant[NUM_SRC-1]};
      end
      if (req_send) begin
        outstanding_q[meta_req_o.ctag] <= 1'b1;
      end
      if (rsp_take && rsp_known_d) begin
        outstanding_q[meta_rsp_i.ctag] <= 1'b0;
      end
    end
  end

  // Reports
  always_comb begin
    err_o = '0;
    stat_o = '0;
    loss_o = '0;
    err_o[ERR_RCC_PARITY] = |err_parity;
    err_o[ERR_RCT_LINE] = rsp_valid_q && rsp_first_q && rsp_known_q && rsp_bad;
    stat_o[STAT_RCC_HIT] = |stat_hit;
    stat_o[STAT_RCC_MISS] = |stat_miss;
    stat_o[STAT_RAM_CORRECTED] = |corrected;
    stat_o[STAT_LOSS_LOCAL] = |loss_local;
    loss_o[LOSS_RCC] = |loss;
    scrub_o = |scrub;
  end

  `RHM_ASSERT_HANDSHAKE(MetaReqHandshake, meta_req_valid_o, meta_req_ready_i, meta_req_o)
  `RHM_ASSERT_HANDSHAKE(DecHandshake, dec_valid_i, dec_ready_o, dec_i)
  `RHM_ASSERT_IMPLY(RequestTagFree, req_send, !outstanding_q[meta_req_o.ctag])
  `RHM_ASSERT_IMPLY(RequestTagNotHeld, req_send && rsp_valid_q && rsp_known_q,
                    meta_req_o.ctag != rsp_q.ctag)
  `RHM_ASSERT_ONEHOT0(GrantOne, grant)
  `RHM_ASSERT(TurnOne, $onehot(turn_q) && turn_req_q == turn_q)
  `RHM_ASSERT_KNOWN(MetaReqValidKnown, meta_req_valid_o)
  `RHM_ASSERT_KNOWN(MetaRspReadyKnown, meta_rsp_ready_o)
  `RHM_ASSERT_INIT(CtagFits, 1 + RANK_W + CTAG_IDX_W <= META_CTAG_W)
  `RHM_ASSERT_INIT(MissSplit, RANK_MISS * NUM_RANKS == MISS_ENTRIES)

endmodule
