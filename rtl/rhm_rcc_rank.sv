// Row-count cache pipeline of one rank
//
// Ops enter S0, which picks one of GCT op, fill, decrement and scrub and reads
// the set from the way RAMs. S1 forwards the two writes the read could not see,
// compares the tags and looks the row up in the miss entries and the write
// slots. S2 computes the count, writes the way and creates write-backs, miss
// entries and count events. Ops to one RCT line are kept at least two cycles
// apart, so S1 never looks at state that the op in S2 is changing for its line.
`include "rhm_assert.svh"

module rhm_rcc_rank
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
#(
    parameter int unsigned RANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input epoch_info_t                  epoch_i,
    input thr_t                         thr_i,
    input rhm_ram_pkg::ram_err_inject_t ram_inject_i,

    // GCT ops
    input  logic    op_valid_i,
    output logic    op_ready_o,
    input  rcc_op_t op_i,

    // Decrements of this rank
    input  logic dec_valid_i,
    output logic dec_ready_o,
    input  dec_t dec_i,

    // Count events
    output logic     cnt_valid_o,
    input  logic     cnt_ready_i,
    output cnt_evt_t cnt_o,

    // Line reads and writes toward the metadata port
    output logic                       rd_valid_o,
    output miss_idx_t                  rd_idx_o,
    output rcc_line_t                  rd_line_o,
    input  logic                       rd_take_i,
    output logic                       wr_valid_o,
    output slot_idx_t                  wr_idx_o,
    output rcc_line_t                  wr_line_o,
    output logic       [LINE_BITS-1:0] wr_data_o,
    output byte_mask_t                 wr_mask_o,
    input  logic                       wr_take_i,

    // Response held by the top
    input  logic                  rsp_valid_i,
    input  logic                  rsp_write_i,
    input  logic [CTAG_IDX_W-1:0] rsp_idx_i,
    input  logic                  rsp_bad_i,
    input  logic [ LINE_BITS-1:0] rsp_data_i,
    output logic                  rsp_done_o,

    // Reports
    output unres_t [BANKS_PER_RANK-1:0] unres_o,
    output logic                        stat_hit_o,
    output logic                        stat_miss_o,
    output logic                        err_parity_o,
    output logic                        corrected_o,
    output logic                        local_o,
    output logic                        loss_o,
    output logic                        scrub_o
);

  logic   ebit_now;
  count_t th_minus1;
  logic   unused_inputs;

  // Only the epoch, its boundary and t_h matter here
  assign unused_inputs = ^{epoch_i, thr_i};

  assign ebit_now = epoch_i.epoch[0];
  assign th_minus1 = thr_i.t_h - 1'b1;

  // t_h of the previous epoch, which a late increment's due report carries.
  // In the boundary cycle thr_i still holds it.
  count_t th_prev_q;
  count_t th_prev;
  epoch_t epoch_prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      th_prev_q <= '0;
    end else if (epoch_i.boundary) begin
      th_prev_q <= thr_i.t_h;
    end
  end

  assign th_prev = epoch_i.boundary ? thr_i.t_h : th_prev_q;
  assign epoch_prev = epoch_i.epoch - 1'b1;

  // ---------------------------------------------------------------------------
  // Reset sweep, scrub and the way RAMs

  logic sweep_q;
  set_t sweep_set_q;
  logic scrub_q;
  set_t scrub_set_q;
  logic scrub_fresh_q;
  logic scrub_advance;
  set_t scrub_set;
  logic scrub_restart;

  logic ram_re;
  set_t ram_raddr;
  logic [RCC_WAYS-1:0] ram_we;
  set_t ram_waddr;
  rcc_entry_t [RCC_WAYS-1:0] ram_wdata;
  rcc_entry_t [RCC_WAYS-1:0] ram_rdata;
  logic [RCC_WAYS-1:0] ram_rcorr;
  logic [RCC_WAYS-1:0] ram_rerr;

  for (genvar w = 0; w < RCC_WAYS; w++) begin : g_way
    rhm_ram_1r1w #(
        .WIDTH($bits(rcc_entry_t)),
        .DEPTH(RCC_SETS),
        .ECC  (1'b1)
    ) u_ram (
        .clk_i,
        .rst_ni,
        .re_i        (ram_re),
        .raddr_i     (ram_raddr),
        .rdata_o     (ram_rdata[w]),
        .rcorr_o     (ram_rcorr[w]),
        .rerr_o      (ram_rerr[w]),
        .we_i        (ram_we[w]),
        .waddr_i     (ram_waddr),
        .wdata_i     (ram_wdata[w]),
        .err_inject_i(ram_inject_i)
    );
  end

  // ---------------------------------------------------------------------------
  // Stage registers

  logic s1_valid_q;
  rcc_pipe_op_t s1_q;
  logic s1_read_q;

  logic s2_valid_q;
  rcc_pipe_op_t s2_q;
  pipe_act_e s2_act_q;
  logic [RCC_WAYS-1:0] s2_way_q;
  logic [RCC_WAYS-1:0] s2_err_q;
  logic [RCC_WAYS-1:0] s2_stale_q;
  logic [RCC_WAYS-1:0] s2_corr_q;
  rcc_entry_t [RCC_WAYS-1:0] s2_ent_q;
  logic s2_careful_q;
  count_t s2_base_q;
  logic s2_lost_q;
  count_t s2_incs_q;
  // Kind and add step, decoded in S1
  logic s2_scrub_q;
  logic s2_dec_q;
  count_t s2_step_q;
  logic s2_victim_wb_q;
  rcc_line_t s2_victim_line_q;
  byte_idx_t s2_victim_byte_q;
  count_t s2_victim_count_q;
  job_mask_t s2_ack_q;
  miss_idx_t s2_midx_q;
  slot_vec_t s2_wait_q;
  // A decrement's epoch compared in S1. A boundary between S1 and S2 also
  // changes the epoch bit, which S2 checks.
  logic s2_epoch_ok_q;
  logic unused_s2_epoch;
  // S1 decides whether the op will apply, or add to an entry of the previous
  // epoch, if the epoch bit has not changed by S2. Only that compare is left
  // to S2, whose writes S1 forwards in the same cycle.
  logic s2_apply_q;
  logic s2_late_hit_q;

  assign unused_s2_epoch = ^s2_q.epoch;

  // Write of the last cycle, for the read that overlapped it
  logic [RCC_WAYS-1:0] wprev_we_q;
  set_t wprev_set_q;
  rcc_entry_t [RCC_WAYS-1:0] wprev_data_q;

  // ---------------------------------------------------------------------------
  // Miss entries and write slots

  logic miss_row_hit;
  miss_idx_t miss_row_idx;
  logic miss_line_hit;
  miss_idx_t miss_line_owner;
  logic miss_repair_hit;
  rcc_line_t miss_repair_line;
  logic miss_repair_ebit;
  count_t miss_fill_incs;
  count_t miss_fill_dec;
  count_t miss_fill_base;
  job_mask_t miss_fill_ack;
  logic miss_alloc;
  logic miss_merge;
  logic miss_done;
  logic [MISS_CNT_W-1:0] miss_free_count;
  logic miss_fill_valid;
  miss_idx_t miss_fill_idx;
  rbank_t miss_fill_bank;
  row_t miss_fill_row;
  logic miss_fill_ebit;
  logic miss_fill_take;
  logic miss_rsp_valid;
  logic miss_rsp_done;
  logic miss_drop_valid;
  rbank_t miss_drop_bank;
  count_t miss_drop_acts;
  logic miss_late_valid;
  miss_idx_t miss_late_idx;
  rbank_t miss_late_bank;
  row_t miss_late_row;
  logic miss_late_ebit;
  count_t miss_late_incs;
  logic take_late;
  logic unused_late_idx;

  assign unused_late_idx = ^miss_late_idx;

  slot_vec_t wb_match;
  logic wb_serve;
  count_t wb_value;
  slot_idx_t wb_next_free;
  logic [WB_CNT_W-1:0] wb_free_count;
  slot_vec_t wb_busy;
  slot_vec_t wb_free;
  logic wb_create;
  logic wb_create_single;
  rcc_line_t wb_create_line;
  byte_idx_t wb_create_byte;
  count_t wb_create_value;
  byte_mask_t wb_create_mask;
  logic wb_repair_valid;
  logic wb_repair_ready;
  logic [WB_CNT_W-1:0] wb_repair_reserve;
  logic wb_ack;
  logic wb_failed;

  // ---------------------------------------------------------------------------
  // S2: count, array write, write-backs, miss entries, events

  logic s2_drop;
  logic s2_apply;
  count_t s2_count;
  logic [RCC_WAYS-1:0] s2_we;
  rcc_entry_t [RCC_WAYS-1:0] s2_wdata;
  logic s2_event;
  count_t s2_event_count;
  count_t s2_event_acts;
  logic s2_resolve;
  logic s2_is_access;
  byte_mask_t s2_init_mask;

  // An op of the previous epoch reaching S2 is not applied to this epoch's
  // state (s2_drop). An increment of it still counts in its own epoch: it
  // adds to the entry of the previous epoch that holds the row (s2_late_hit),
  // or else reports the row due in that epoch, as does a late report of a
  // miss entry (PK_LATE).
  logic s2_late_hit;
  logic s2_late_event;

  assign s2_is_access = s2_q.kind inside {PK_INC, PK_DEC};
  assign s2_drop = s2_valid_q && !(s2_q.kind inside {PK_SCRUB, PK_LATE}) &&
      ((s2_q.ebit != ebit_now) || (s2_q.kind == PK_DEC && !s2_epoch_ok_q));
  assign s2_apply = s2_apply_q && (s2_q.ebit == ebit_now);
  assign s2_late_hit = s2_late_hit_q && (s2_q.ebit != ebit_now);
  assign s2_late_event = (s2_drop && s2_q.kind == PK_INC) || (s2_valid_q && s2_q.kind == PK_LATE);

  // One add or subtract with saturation. A decrement served from t_h - 1 is
  // not taken off it, because that value already stands for a count we lost.
  // Both results are formed and then picked, because S1 forwards the count.
  always_comb begin
    logic [COUNT_W:0] sum;
    logic [COUNT_W:0] difference;
    sum = {1'b0, s2_base_q} + {1'b0, s2_step_q};
    difference = {1'b0, s2_base_q} - {1'b0, s2_q.value};
    if (!s2_dec_q) begin
      s2_count = sum[COUNT_W] ? count_t'(COUNT_MAX) : sum[COUNT_W-1:0];
    end else if (s2_lost_q) begin
      s2_count = s2_base_q;
    end else begin
      s2_count = difference[COUNT_W] ? '0 : difference[COUNT_W-1:0];
    end
  end

  // Group mask of an initializing write
  always_comb begin
    if (GROUP_ROWS >= RCT_ROWS_PER_LINE) begin
      s2_init_mask = '1;
    end else begin
      s2_init_mask = byte_mask_t'((64'(1) << GROUP_ROWS) - 1) <<
          (byte_of(s2_q.row) & ~byte_idx_t'(GROUP_ROWS - 1));
    end
  end

  // Way writes: corrected ways, the op's way, unreadable ways and stale ways
  // of a scrub. A corrected word is written back as read unless the op writes
  // its way anyway. An unreadable way becomes an empty entry that marks its
  // set careful, and every entry written into a careful set carries the mark
  // on, so it lasts until the epoch bit changes.
  always_comb begin
    for (int w = 0; w < RCC_WAYS; w++) begin
      s2_we[w] = 1'b0;
      s2_wdata[w] = '0;
      if (s2_valid_q && s2_corr_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = s2_ent_q[w];
      end
      if (s2_valid_q && s2_err_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w].ebit = ebit_now;
        s2_wdata[w].careful = 1'b1;
      end
      if (s2_scrub_q && s2_stale_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = '0;
      end
      if (s2_late_hit && s2_way_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = '{
            valid: 1'b1,
            ebit: s2_q.ebit,
            dirty: 1'b1,
            careful: 1'b0,
            tag: s2_q.tag,
            count: s2_count
        };
      end
      if (s2_apply && s2_way_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = '{
            valid: 1'b1,
            ebit: ebit_now,
            dirty: 1'b1,
            careful: s2_careful_q,
            tag: s2_q.tag,
            count: s2_count
        };
      end
    end
  end

  // Write-backs and initializing writes
  always_comb begin
    wb_create = 1'b0;
    wb_create_single = 1'b1;
    wb_create_line = s2_victim_line_q;
    wb_create_byte = s2_victim_byte_q;
    wb_create_value = s2_victim_count_q;
    wb_create_mask = '0;
    if (s2_apply && s2_act_q != ACT_HIT && s2_victim_wb_q) begin
      wb_create = 1'b1;
    end
    if (s2_valid_q && !s2_drop && s2_q.kind == PK_INIT) begin
      wb_create = 1'b1;
      wb_create_single = 1'b0;
      wb_create_line = s2_q.line;
      wb_create_byte = '0;
      wb_create_value = s2_q.value;
      wb_create_mask = s2_init_mask;
    end
  end

  // Miss entries
  assign miss_alloc = s2_valid_q && !s2_drop && s2_is_access &&
      (s2_act_q inside {ACT_WAIT, ACT_SHARE, ACT_READ});
  assign miss_merge = s2_valid_q && !s2_drop && s2_is_access && (s2_act_q == ACT_MERGE);
  assign miss_done = s2_apply && (s2_q.kind == PK_FILL);

  // Count events
  always_comb begin
    s2_event = 1'b0;
    s2_event_count = s2_count;
    s2_event_acts = '0;
    if (s2_apply) begin
      s2_event = 1'b1;
      if (s2_q.kind == PK_FILL) begin
        s2_event_acts = s2_incs_q;
      end else if (s2_q.kind == PK_INC) begin
        s2_event_acts = count_t'(1);
      end
    end
    if (s2_valid_q && !s2_drop && s2_q.kind == PK_INIT && s2_q.last_part) begin
      s2_event = 1'b1;
      s2_event_count = s2_q.value;
      s2_event_acts = count_t'(1);
    end
    // Late increments, in the previous epoch
    if (s2_late_event) begin
      s2_event = 1'b1;
      s2_event_count = s2_late_hit ? s2_count : th_prev;
      s2_event_acts = (s2_q.kind == PK_LATE) ? s2_q.value : count_t'(1);
    end
  end

  // The value of an initialization of the previous epoch is below its t_h, so
  // it makes no row due and its ACT is resolved without an event
  assign s2_resolve = s2_drop && s2_q.kind == PK_INIT && s2_q.last_part;

  // ---------------------------------------------------------------------------
  // S1: forward, compare, look up

  rcc_entry_t [RCC_WAYS-1:0] s1_ent;
  logic [RCC_WAYS-1:0] s1_corr;
  logic [RCC_WAYS-1:0] s1_err;
  logic [RCC_WAYS-1:0] s1_hit;
  logic [RCC_WAYS-1:0] s1_stale;
  logic [RCC_WAYS-1:0] s1_way;
  logic s1_careful;
  rcc_entry_t s1_victim;
  row_t s1_victim_row;
  logic [RCC_WAYS-1:0] s1_victim_way;
  pipe_act_e s1_act;
  count_t s1_base;
  logic s1_lost;
  logic unused_victim;

  assign unused_victim = ^{s1_victim.careful, s1_victim.valid, s1_victim.ebit, s1_victim.dirty};
  slot_vec_t s1_wait;

  // The rotating way moves when S2 replaces it, and S1 sees the move at once
  logic [RCC_WAYS-1:0] rot_q;
  logic [RCC_WAYS-1:0] rot_next;

  assign rot_next = (s2_apply && s2_act_q != ACT_HIT && s2_way_q == rot_q) ?
      {rot_q[RCC_WAYS-2:0], rot_q[RCC_WAYS-1]} : rot_q;

  rhm_rcc_lookup u_lookup (
      .clk_i,
      .rst_ni,
      .ebit_i            (ebit_now),
      .lost_value_i      (th_minus1),
      .valid_i           (s1_valid_q),
      .op_i              (s1_q),
      .read_i            (s1_read_q),
      .ram_rdata_i       (ram_rdata),
      .ram_rcorr_i       (ram_rcorr),
      .ram_rerr_i        (ram_rerr),
      .s2_valid_i        (s2_valid_q),
      .s2_set_i          (s2_q.set),
      .s2_we_i           (s2_we),
      .s2_wdata_i        (s2_wdata),
      .wprev_we_i        (wprev_we_q),
      .wprev_set_i       (wprev_set_q),
      .wprev_data_i      (wprev_data_q),
      .rot_i             (rot_next),
      .miss_row_hit_i    (miss_row_hit),
      .miss_line_hit_i   (miss_line_hit),
      .miss_repair_hit_i (miss_repair_hit),
      .miss_repair_line_i(miss_repair_line),
      .miss_fill_base_i  (miss_fill_base),
      .miss_fill_dec_i   (miss_fill_dec),
      .wb_match_i        (wb_match),
      .wb_serve_i        (wb_serve),
      .wb_value_i        (wb_value),
      .wb_next_free_i    (wb_next_free),
      .wb_create_i       (wb_create),
      .wb_create_single_i(wb_create_single),
      .wb_create_line_i  (wb_create_line),
      .wb_repair_ready_i (wb_repair_ready),
      .ent_o             (s1_ent),
      .corr_o            (s1_corr),
      .err_o             (s1_err),
      .hit_o             (s1_hit),
      .stale_o           (s1_stale),
      .way_o             (s1_way),
      .careful_o         (s1_careful),
      .victim_o          (s1_victim),
      .victim_row_o      (s1_victim_row),
      .victim_way_o      (s1_victim_way),
      .act_o             (s1_act),
      .base_o            (s1_base),
      .lost_o            (s1_lost),
      .wait_o            (s1_wait)
  );

  // The victim's write-back flag, line and byte are formed for every way and
  // only then selected, because the victim way is decided late in S1
  logic [RCC_WAYS-1:0] s1_way_wb;
  rcc_line_t s1_victim_line;
  byte_idx_t s1_victim_byte;

  always_comb begin
    s1_victim_line = '0;
    s1_victim_byte = '0;
    for (int w = 0; w < RCC_WAYS; w++) begin
      row_t way_row;
      way_row = row_of(s1_q.set, s1_ent[w].tag);
      s1_way_wb[w] = s1_ent[w].valid && (s1_ent[w].ebit == s1_q.ebit) && s1_ent[w].dirty;
      s1_victim_line |= s1_victim_way[w] ? line_of(s1_ent[w].tag[TAG_W-1-:RBANK_W], way_row) : '0;
      s1_victim_byte |= s1_victim_way[w] ? byte_of(way_row) : '0;
    end
  end

  `RHM_ASSERT_IMPLY(VictimWayOneHot, s1_valid_q, $onehot(s1_victim_way))
  `RHM_ASSERT_IMPLY(
      VictimWriteBack, s1_valid_q,
      ((s1_victim_way & s1_way_wb) != '0) == (s1_victim.valid && (s1_victim.ebit == s1_q.ebit) && s1_victim.dirty))
  `RHM_ASSERT_IMPLY(VictimLine, s1_valid_q, s1_victim_line == line_of(
                    s1_victim.tag[TAG_W-1-:RBANK_W], s1_victim_row))
  `RHM_ASSERT_IMPLY(VictimByte, s1_valid_q, s1_victim_byte == byte_of(s1_victim_row))

  // ---------------------------------------------------------------------------
  // S0: pick an op

  logic [RCC_EVT_USED_W-1:0] evt_used;
  logic take_gct;
  logic take_fill;
  logic take_dec;
  logic take_scrub;
  logic gct_last_part;
  logic issue;
  rcc_pipe_op_t issue_op;
  logic [1:0] inflight_write;

  rhm_rcc_issue u_issue (
      .clk_i,
      .rst_ni,
      .ebit_i          (ebit_now),
      .hold_i          (sweep_q),
      .op_valid_i,
      .op_i,
      .fill_valid_i    (miss_fill_valid),
      .fill_idx_i      (miss_fill_idx),
      .fill_bank_i     (miss_fill_bank),
      .fill_row_i      (miss_fill_row),
      .fill_ebit_i     (miss_fill_ebit),
      .dec_valid_i,
      .dec_i,
      .scrub_valid_i   (scrub_q),
      .scrub_set_i     (scrub_set),
      .late_valid_i    (miss_late_valid),
      .late_bank_i     (miss_late_bank),
      .late_row_i      (miss_late_row),
      .late_ebit_i     (miss_late_ebit),
      .late_incs_i     (miss_late_incs),
      .s1_valid_i      (s1_valid_q),
      .s1_kind_i       (s1_q.kind),
      .s1_line_i       (s1_q.line),
      .s2_valid_i      (s2_valid_q),
      .s2_kind_i       (s2_q.kind),
      .miss_free_i     (miss_free_count),
      .slot_free_i     (wb_free_count),
      .evt_used_i      (evt_used),
      .repair_wait_i   (wb_repair_valid),
      .take_gct_o      (take_gct),
      .take_fill_o     (take_fill),
      .take_dec_o      (take_dec),
      .take_scrub_o    (take_scrub),
      .take_late_o     (take_late),
      .gct_last_part_o (gct_last_part),
      .issue_o         (issue),
      .issue_op_o      (issue_op),
      .inflight_write_o(inflight_write)
  );

  assign op_ready_o = take_gct && gct_last_part;
  assign dec_ready_o = take_dec;
  assign miss_fill_take = take_fill;

  // RAM ports: the sweep owns the write port until every set is invalid
  always_comb begin
    // The ways are read in every cycle, which keeps the late pick off the read
    // enable. S1 looks at the read only for an op that needed it.
    ram_re = 1'b1;
    ram_raddr = issue_op.set;
    ram_we = s2_we;
    ram_waddr = s2_q.set;
    ram_wdata = s2_wdata;
    if (sweep_q) begin
      ram_we = '1;
      ram_waddr = sweep_set_q;
      ram_wdata = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers

  assign scrub_restart = epoch_i.boundary;

  // The scrub position moves on when its step is in S1, so the late pick in S0
  // only has to stop the walk. A step in S1 right after a restart belongs to
  // the old walk.
  assign scrub_advance = s1_valid_q && s1_q.kind == PK_SCRUB && !scrub_fresh_q;
  assign scrub_set = scrub_set_q + set_t'(scrub_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
      scrub_q <= 1'b0;
      scrub_set_q <= '0;
      scrub_fresh_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_apply_q <= 1'b0;
      s2_late_hit_q <= 1'b0;
      s2_scrub_q <= 1'b0;
      wprev_we_q <= '0;
      rot_q <= RCC_WAYS'(1);
    end else begin
      if (sweep_q) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        if (32'(sweep_set_q) == RCC_SETS - 1) begin
          sweep_q <= 1'b0;
        end
      end
      scrub_fresh_q <= scrub_restart;
      if (scrub_restart) begin
        scrub_q <= 1'b1;
        scrub_set_q <= '0;
      end else begin
        scrub_set_q <= scrub_set;
        if (take_scrub && 32'(scrub_set) == RCC_SETS - 1) begin
          scrub_q <= 1'b0;
        end
      end
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s2_apply_q <= s1_valid_q && ((s1_q.kind == PK_FILL) ||
          (s1_q.kind == PK_INC && s1_act inside {ACT_HIT, ACT_SERVE}) ||
          (s1_q.kind == PK_DEC && s1_act inside {ACT_HIT, ACT_SERVE} &&
           s1_q.epoch == epoch_i.epoch));
      s2_late_hit_q <= s1_valid_q && s1_q.kind == PK_INC && s1_act == ACT_HIT;
      s2_scrub_q <= s1_valid_q && s1_q.kind == PK_SCRUB;
      wprev_we_q <= sweep_q ? '0 : s2_we;
      rot_q <= rot_next;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= issue_op;
    s1_read_q <= issue && (issue_op.kind != PK_INIT);
    s2_q <= s1_q;
    s2_act_q <= s1_act;
    s2_way_q <= s1_way;
    s2_err_q <= s1_err;
    s2_stale_q <= s1_stale;
    s2_corr_q <= s1_corr;
    s2_ent_q <= s1_ent;
    s2_careful_q <= s1_careful;
    s2_base_q <= s1_base;
    s2_lost_q <= s1_lost;
    s2_incs_q <= miss_fill_incs;
    s2_dec_q <= s1_q.kind == PK_DEC;
    s2_step_q <= (s1_q.kind == PK_FILL) ? miss_fill_incs : count_t'(1);
    s2_ack_q <= (s1_q.kind == PK_FILL) ? miss_fill_ack : s1_q.ack;
    s2_victim_wb_q <= ((s1_victim_way & s1_way_wb) != '0) && (s1_act != ACT_HIT);
    s2_victim_line_q <= s1_victim_line;
    s2_victim_byte_q <= s1_victim_byte;
    s2_victim_count_q <= s1_victim.count;
    s2_midx_q <= (s1_act == ACT_MERGE) ? miss_row_idx : miss_line_owner;
    s2_wait_q <= s1_wait;
    s2_epoch_ok_q <= s1_q.epoch == epoch_i.epoch;
    wprev_set_q <= s2_q.set;
    wprev_data_q <= s2_wdata;
  end

  // ---------------------------------------------------------------------------
  // Miss entries, write slots and the response

  // The response is never held for a write slot, because write
  // acknowledgements behind it would be held too. A failed read's repair waits
  // in its owner entry instead.
  assign miss_rsp_valid = rsp_valid_i && !rsp_write_i;
  assign wb_ack = rsp_valid_i && rsp_write_i;
  assign rsp_done_o = wb_ack || (miss_rsp_valid && miss_rsp_done);
  assign wb_repair_reserve = WB_CNT_W'(inflight_write);

  rhm_rcc_miss u_miss (
      .clk_i,
      .rst_ni,
      .ebit_i           (ebit_now),
      .look_bank_i      (s1_q.bank),
      .look_row_i       (s1_q.row),
      .look_ebit_i      (s1_q.ebit),
      .look_row_hit_o   (miss_row_hit),
      .look_row_idx_o   (miss_row_idx),
      .look_line_hit_o  (miss_line_hit),
      .look_line_owner_o(miss_line_owner),
      .look_repair_hit_o(miss_repair_hit),
      .fill_read_idx_i  (s1_q.midx),
      .fill_incs_o      (miss_fill_incs),
      .fill_dec_o       (miss_fill_dec),
      .fill_base_o      (miss_fill_base),
      .fill_ack_o       (miss_fill_ack),
      .alloc_valid_i    (miss_alloc),
      .alloc_act_i      (s2_act_q),
      .alloc_bank_i     (s2_q.bank),
      .alloc_row_i      (s2_q.row),
      .alloc_ebit_i     (s2_q.ebit),
      .alloc_incs_i     ((s2_q.kind == PK_INC) ? count_t'(1) : count_t'(0)),
      .alloc_dec_i      ((s2_q.kind == PK_DEC) ? s2_q.value : count_t'(0)),
      .alloc_ack_i      (s2_q.ack),
      .alloc_owner_i    (s2_midx_q),
      .alloc_wait_i     (s2_wait_q),
      .merge_valid_i    (miss_merge),
      .merge_idx_i      (s2_midx_q),
      .merge_inc_i      (s2_q.kind == PK_INC),
      .merge_amount_i   (s2_q.value),
      .merge_ack_i      (s2_q.ack),
      .done_valid_i     (miss_done),
      .done_idx_i       (s2_q.midx),
      .free_count_o     (miss_free_count),
      .fill_valid_o     (miss_fill_valid),
      .fill_idx_o       (miss_fill_idx),
      .fill_bank_o      (miss_fill_bank),
      .fill_row_o       (miss_fill_row),
      .fill_ebit_o      (miss_fill_ebit),
      .fill_take_i      (miss_fill_take),
      .late_valid_o     (miss_late_valid),
      .late_idx_o       (miss_late_idx),
      .late_bank_o      (miss_late_bank),
      .late_row_o       (miss_late_row),
      .late_ebit_o      (miss_late_ebit),
      .late_incs_o      (miss_late_incs),
      .late_take_i      (take_late),
      .repair_valid_o   (wb_repair_valid),
      .repair_line_o    (miss_repair_line),
      .repair_ebit_o    (miss_repair_ebit),
      .repair_take_i    (wb_repair_ready),
      .read_valid_o     (rd_valid_o),
      .read_idx_o       (rd_idx_o),
      .read_line_o      (rd_line_o),
      .read_take_i      (rd_take_i),
      .rsp_valid_i      (miss_rsp_valid),
      .rsp_idx_i        (miss_idx_t'(rsp_idx_i)),
      .rsp_bad_i        (rsp_bad_i),
      .rsp_data_i       (rsp_data_i),
      .rsp_bad_value_i  (th_minus1),
      .rsp_done_o       (miss_rsp_done),
      .slot_busy_i      (wb_busy),
      .slot_free_i      (wb_free),
      .drop_valid_o     (miss_drop_valid),
      .drop_bank_o      (miss_drop_bank),
      .drop_acts_o      (miss_drop_acts)
  );

  rhm_rcc_wbuf u_wbuf (
      .clk_i,
      .rst_ni,
      .ebit_i          (ebit_now),
      .look_line_i     (s1_q.line),
      .look_byte_i     (byte_of(s1_q.row)),
      .look_ebit_i     (s1_q.ebit),
      .look_match_o    (wb_match),
      .look_serve_o    (wb_serve),
      .look_value_o    (wb_value),
      .next_free_o     (wb_next_free),
      .free_count_o    (wb_free_count),
      .busy_o          (wb_busy),
      .free_o          (wb_free),
      .create_valid_i  (wb_create),
      .create_single_i (wb_create_single),
      .create_line_i   (wb_create_line),
      .create_byte_i   (wb_create_byte),
      .create_value_i  (wb_create_value),
      .create_mask_i   (wb_create_mask),
      .create_ebit_i   (ebit_now),
      .repair_valid_i  (wb_repair_valid),
      .repair_line_i   (miss_repair_line),
      .repair_ebit_i   (miss_repair_ebit),
      .repair_reserve_i(wb_repair_reserve),
      .repair_ready_o  (wb_repair_ready),
      .issue_valid_o   (wr_valid_o),
      .issue_idx_o     (wr_idx_o),
      .issue_line_o    (wr_line_o),
      .issue_data_o    (wr_data_o),
      .issue_mask_o    (wr_mask_o),
      .issue_take_i    (wr_take_i),
      .ack_valid_i     (wb_ack),
      .ack_idx_i       (slot_idx_t'(rsp_idx_i)),
      .ack_bad_i       (rsp_bad_i),
      .bad_value_i     (th_minus1),
      .failed_o        (wb_failed)
  );

  // ---------------------------------------------------------------------------
  // Count events and unresolved ACTs

  rcc_evt_t evt_in;

  always_comb begin
    evt_in.evt.bank = bank_of(rank_t'(RANK), s2_q.bank[RBANK_W-1-:BG_W], s2_q.bank[BA_W-1:0]);
    evt_in.evt.row = s2_q.row;
    evt_in.evt.count = s2_event_count;
    evt_in.evt.epoch = s2_late_event ? epoch_prev : epoch_i.epoch;
    evt_in.evt.table_row = 1'b0;
    evt_in.evt.exact = 1'b0;
    evt_in.evt.ack = s2_apply ? s2_ack_q : '0;
    evt_in.evt.ack_only = 1'b0;
    evt_in.acts = s2_event_acts;
  end

  rhm_rcc_count u_count (
      .clk_i,
      .rst_ni,
      .evt_valid_i    (s2_event),
      .evt_i          (evt_in),
      .evt_used_o     (evt_used),
      .cnt_valid_o,
      .cnt_ready_i,
      .cnt_o,
      .accept_valid_i (op_valid_i && op_ready_o),
      .accept_bank_i  (op_i.bank),
      .resolve_valid_i(s2_resolve),
      .resolve_bank_i (s2_q.bank),
      .drop_valid_i   (miss_drop_valid),
      .drop_bank_i    (miss_drop_bank),
      .drop_acts_i    (miss_drop_acts),
      .unres_o
  );

  // ---------------------------------------------------------------------------
  // Reports

  assign stat_hit_o = s2_valid_q && !s2_drop && s2_is_access && (s2_act_q == ACT_HIT);
  assign stat_miss_o = s2_valid_q && !s2_drop && s2_is_access && (s2_act_q != ACT_HIT);
  assign err_parity_o = s2_valid_q && (s2_err_q != '0);
  assign corrected_o = s2_valid_q && (s2_corr_q != '0);
  assign local_o = err_parity_o || wb_failed;
  assign loss_o = epoch_i.boundary && scrub_q;
  assign scrub_o = scrub_q;

  // ---------------------------------------------------------------------------
  // Assertions

  `RHM_ASSERT_HANDSHAKE(OpHandshake, op_valid_i, op_ready_o, op_i)
  `RHM_ASSERT_HANDSHAKE(DecHandshake, dec_valid_i, dec_ready_o, dec_i)
  `RHM_ASSERT_IMPLY(NoReadySweeping, sweep_q, !op_ready_o && !dec_ready_o)
  `RHM_ASSERT_IMPLY(DecAckOne, s2_apply && s2_q.kind == PK_DEC, $onehot(s2_ack_q))
  `RHM_ASSERT_IMPLY(AckOtherLane, evt_in.evt.ack != '0, (evt_in.evt.ack >> JOB_SLOTS) == '0)
  `RHM_ASSERT_IMPLY(FillNotCached, s1_valid_q && s1_q.kind == PK_FILL && s1_q.ebit == ebit_now,
                    s1_hit == '0)
  `RHM_ASSERT_IMPLY(SameLineApart,
                    s1_valid_q && s2_valid_q && s1_q.kind != PK_SCRUB && s2_q.kind != PK_SCRUB,
                    s1_q.line != s2_q.line)
  `RHM_ASSERT_IMPLY(AllocCredit, miss_alloc, miss_free_count != '0)
  `RHM_ASSERT_IMPLY(WriteCredit, wb_create, wb_free_count != '0)
  `RHM_ASSERT_IMPLY(ScrubDoneByBoundary, epoch_i.boundary, !scrub_q)
  `RHM_ASSERT_KNOWN(OpReadyKnown, op_ready_o)
  `RHM_ASSERT_INIT(LinesCoverGroup, GROUP_LINES == 1 || GROUP_W == PART_W + BYTE_W)
  `RHM_ASSERT_INIT(SetBitsInRow, SET_W <= ROW_W)

endmodule
