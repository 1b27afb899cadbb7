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

  input epoch_info_t epoch_i,
  input thr_t        thr_i,
  input logic        ram_inject_i,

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
  output logic                 rd_valid_o,
  output miss_idx_t            rd_idx_o,
  output rcc_line_t            rd_line_o,
  input  logic                 rd_take_i,
  output logic                 wr_valid_o,
  output slot_idx_t            wr_idx_o,
  output rcc_line_t            wr_line_o,
  output logic [LINE_BITS-1:0] wr_data_o,
  output byte_mask_t           wr_mask_o,
  input  logic                 wr_take_i,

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
  output logic                        loss_o
);

  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned EVT_USED_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned UNRES_CALC_W = COUNT_W + 3;
  localparam logic [UNRES_CALC_W-1:0] UNRES_MAX = UNRES_CALC_W'((1 << UNRES_W) - 1);
  localparam int unsigned PART_FIELD = (GROUP_LINES - 1) << BYTE_W;

  typedef struct packed {
    pipe_kind_e kind;
    rbank_t bank;
    row_t row;
    rcc_line_t line;
    set_t set;
    tag_t tag;
    count_t value;
    epoch_t epoch;
    logic ebit;
    miss_idx_t midx;
    logic last_part;
  } pipe_op_t;

  logic ebit_now;
  count_t th_minus1;
  logic unused_inputs;

  // Only the epoch, its boundary and t_h matter here
  assign unused_inputs = ^{epoch_i, thr_i};

  assign ebit_now = epoch_i.epoch[0];
  assign th_minus1 = thr_i.t_h - 1'b1;

  // ---------------------------------------------------------------------------
  // Reset sweep, scrub and the way RAMs

  logic sweep_q;
  set_t sweep_set_q;
  logic scrub_q;
  set_t scrub_set_q;
  logic scrub_restart;

  logic ram_re;
  set_t ram_raddr;
  logic [RCC_WAYS-1:0] ram_we;
  set_t ram_waddr;
  rcc_entry_t [RCC_WAYS-1:0] ram_wdata;
  rcc_entry_t [RCC_WAYS-1:0] ram_rdata;
  logic [RCC_WAYS-1:0] ram_rerr;

  for (genvar w = 0; w < RCC_WAYS; w++) begin : g_way
    rhm_ram_1r1w #(
      .WIDTH($bits(rcc_entry_t)),
      .DEPTH(RCC_SETS)
    ) u_ram (
      .clk_i,
      .re_i        (ram_re),
      .raddr_i     (ram_raddr),
      .rdata_o     (ram_rdata[w]),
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
  pipe_op_t s1_q;
  logic s1_read_q;

  logic s2_valid_q;
  pipe_op_t s2_q;
  pipe_act_e s2_act_q;
  logic [RCC_WAYS-1:0] s2_way_q;
  logic [RCC_WAYS-1:0] s2_err_q;
  logic [RCC_WAYS-1:0] s2_stale_q;
  rcc_entry_t [RCC_WAYS-1:0] s2_ent_q;
  count_t s2_base_q;
  count_t s2_incs_q;
  logic s2_victim_wb_q;
  rcc_line_t s2_victim_line_q;
  byte_idx_t s2_victim_byte_q;
  count_t s2_victim_count_q;
  miss_idx_t s2_midx_q;
  slot_vec_t s2_wait_q;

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
  logic wb_loss;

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

  assign s2_is_access = s2_q.kind inside {PK_INC, PK_DEC};
  assign s2_drop = s2_valid_q && (s2_q.kind != PK_SCRUB) &&
      ((s2_q.ebit != ebit_now) || (s2_q.kind == PK_DEC && s2_q.epoch != epoch_i.epoch));
  assign s2_apply = s2_valid_q && !s2_drop &&
      ((s2_q.kind == PK_FILL) || (s2_is_access && s2_act_q inside {ACT_HIT, ACT_SERVE}));

  // One add or subtract with saturation
  always_comb begin
    logic [COUNT_W:0] sum;
    sum = '0;
    if (s2_q.kind == PK_DEC) begin
      s2_count = (s2_base_q > s2_q.value) ? s2_base_q - s2_q.value : '0;
    end else begin
      sum = {1'b0, s2_base_q} + {1'b0, (s2_q.kind == PK_FILL) ? s2_incs_q : count_t'(1)};
      s2_count = sum[COUNT_W] ? count_t'(COUNT_MAX) : sum[COUNT_W-1:0];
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

  // Way writes: the op's way, ways in parity error and stale ways of a scrub
  always_comb begin
    for (int w = 0; w < RCC_WAYS; w++) begin
      s2_we[w] = 1'b0;
      s2_wdata[w] = '0;
      if (s2_valid_q && s2_err_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = '{
            valid: 1'b1,
            ebit: ebit_now,
            dirty: 1'b1,
            tag: s2_ent_q[w].tag,
            count: th_minus1
        };
      end
      if (s2_valid_q && s2_q.kind == PK_SCRUB && s2_stale_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = '0;
      end
      if (s2_apply && s2_way_q[w]) begin
        s2_we[w] = 1'b1;
        s2_wdata[w] = '{valid: 1'b1, ebit: ebit_now, dirty: 1'b1, tag: s2_q.tag, count: s2_count};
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
  end

  assign s2_resolve = s2_drop && ((s2_q.kind == PK_INC) || (s2_q.kind == PK_INIT && s2_q.last_part));

  // ---------------------------------------------------------------------------
  // S1: forward, compare, look up

  rcc_entry_t [RCC_WAYS-1:0] s1_ent;
  logic [RCC_WAYS-1:0] s1_err;
  logic [RCC_WAYS-1:0] s1_cur;
  logic [RCC_WAYS-1:0] s1_hit;
  logic [RCC_WAYS-1:0] s1_free;
  logic [RCC_WAYS-1:0] s1_clean;
  logic [RCC_WAYS-1:0] s1_stale;
  logic [RCC_WAYS-1:0] s1_hit_way;
  logic [RCC_WAYS-1:0] s1_victim_way;
  logic [RCC_WAYS-1:0] s1_way;
  logic [RCC_WAYS-1:0] rot_q;
  count_t s1_hit_count;
  rcc_entry_t s1_victim;
  logic s1_victim_err;
  pipe_act_e s1_act;
  slot_vec_t s1_wait;
  count_t s1_base;
  row_t s1_victim_row;

  always_comb begin
    for (int w = 0; w < RCC_WAYS; w++) begin
      s1_ent[w] = ram_rdata[w];
      s1_err[w] = ram_rerr[w] && s1_read_q;
      if (wprev_we_q[w] && wprev_set_q == s1_q.set) begin
        s1_ent[w] = wprev_data_q[w];
        s1_err[w] = 1'b0;
      end
      if (s2_we[w] && s2_q.set == s1_q.set && s2_valid_q) begin
        s1_ent[w] = s2_wdata[w];
        s1_err[w] = 1'b0;
      end
      s1_err[w] = s1_err[w] && s1_valid_q;
      s1_cur[w] = (s1_ent[w].valid && s1_ent[w].ebit == s1_q.ebit) || s1_err[w];
      s1_hit[w] = s1_cur[w] && (s1_ent[w].tag == s1_q.tag);
      s1_free[w] = !s1_cur[w];
      s1_clean[w] = s1_cur[w] && !s1_ent[w].dirty && !s1_err[w];
      s1_stale[w] = s1_ent[w].valid && (s1_ent[w].ebit != ebit_now) && !s1_err[w];
    end
  end

  // The rotating way moves when S2 replaces it, and S1 sees the move at once
  logic [RCC_WAYS-1:0] rot_next;

  assign rot_next = (s2_apply && s2_act_q != ACT_HIT && s2_way_q == rot_q) ?
      {rot_q[RCC_WAYS-2:0], rot_q[RCC_WAYS-1]} : rot_q;

  // First hit, else first free way, else first clean way, else the rotating way
  always_comb begin
    s1_hit_way = '0;
    s1_victim_way = '0;
    s1_hit_count = '0;
    for (int w = RCC_WAYS - 1; w >= 0; w--) begin
      if (s1_hit[w]) begin
        s1_hit_way = '0;
        s1_hit_way[w] = 1'b1;
        s1_hit_count = s1_err[w] ? th_minus1 : s1_ent[w].count;
      end
    end
    if (s1_free != '0) begin
      for (int w = RCC_WAYS - 1; w >= 0; w--) begin
        if (s1_free[w]) begin
          s1_victim_way = '0;
          s1_victim_way[w] = 1'b1;
        end
      end
    end else if (s1_clean != '0) begin
      for (int w = RCC_WAYS - 1; w >= 0; w--) begin
        if (s1_clean[w]) begin
          s1_victim_way = '0;
          s1_victim_way[w] = 1'b1;
        end
      end
    end else begin
      s1_victim_way = rot_next;
    end
    s1_victim = '0;
    s1_victim_err = 1'b0;
    for (int w = 0; w < RCC_WAYS; w++) begin
      if (s1_victim_way[w]) begin
        s1_victim = s1_ent[w];
        s1_victim_err = s1_err[w];
      end
    end
    s1_victim_row = row_of(s1_q.set, s1_victim.tag);
  end

  // Writes to the line, with the one S2 or a repair creates in this cycle. A
  // repair still waiting for a slot counts as one more value write.
  logic s1_repair;

  assign s1_repair = miss_repair_hit && !(wb_repair_ready && miss_repair_line == s1_q.line);

  always_comb begin
    s1_wait = wb_match;
    if (s2_valid_q && wb_create && wb_create_single && wb_create_line == s1_q.line) begin
      s1_wait[wb_next_free] = 1'b1;
    end
    if (wb_repair_ready && miss_repair_line == s1_q.line) begin
      s1_wait[wb_next_free] = 1'b1;
    end
  end

  always_comb begin
    s1_act = ACT_OTHER;
    s1_base = s1_hit_count;
    if (s1_q.kind inside {PK_INC, PK_DEC}) begin
      if (s1_hit != '0) begin
        s1_act = ACT_HIT;
      end else if (miss_row_hit) begin
        s1_act = ACT_MERGE;
      end else if (s1_wait != '0 || s1_repair) begin
        // Serve only from the one value write to the line
        if (wb_serve && s1_wait == wb_match && !s1_repair) begin
          s1_act = ACT_SERVE;
          s1_base = wb_value;
        end else if (s1_wait == '0) begin
          s1_act = ACT_SERVE;
          s1_base = th_minus1;
        end else begin
          s1_act = ACT_WAIT;
        end
      end else if (miss_line_hit) begin
        s1_act = ACT_SHARE;
      end else begin
        s1_act = ACT_READ;
      end
    end else if (s1_q.kind == PK_FILL) begin
      s1_base = (miss_fill_base > miss_fill_dec) ? miss_fill_base - miss_fill_dec : '0;
    end
  end

  always_comb begin
    s1_way = s1_victim_way;
    // A fill whose row sits in a way with a parity error takes that way
    if (s1_act == ACT_HIT || (s1_q.kind == PK_FILL && s1_hit != '0)) begin
      s1_way = s1_hit_way;
    end
  end

  // ---------------------------------------------------------------------------
  // S0: pick an op

  logic [1:0] inflight_alloc;
  logic [1:0] inflight_write;
  logic [1:0] inflight_event;
  logic gct_first_q;
  logic [PART_W-1:0] part_q;
  logic gct_last_part;
  pipe_op_t gct_cand;
  pipe_op_t fill_cand;
  pipe_op_t dec_cand;
  pipe_op_t scrub_cand;
  logic gct_ok;
  logic fill_ok;
  logic dec_ok;
  logic scrub_ok;
  logic take_gct;
  logic take_fill;
  logic take_dec;
  logic take_scrub;
  logic issue;
  pipe_op_t issue_op;
  row_t part_row;

  function automatic logic may_alloc(input pipe_kind_e kind);
    return kind inside {PK_INC, PK_DEC};
  endfunction

  function automatic logic may_write(input pipe_kind_e kind);
    return kind != PK_SCRUB;
  endfunction

  always_comb begin
    inflight_alloc = 2'(s1_valid_q && may_alloc(s1_q.kind)) + 2'(s2_valid_q && may_alloc(s2_q.kind));
    inflight_write = 2'(s1_valid_q && may_write(s1_q.kind)) + 2'(s2_valid_q && may_write(s2_q.kind));
    inflight_event = inflight_write;
  end

  function automatic logic credits_ok(input pipe_kind_e kind, input logic [1:0] na,
                                      input logic [1:0] nw, input logic [1:0] ne,
                                      input logic [MISS_CNT_W-1:0] miss_room,
                                      input logic [WB_CNT_W-1:0] slot_room,
                                      input logic [EVT_USED_W-1:0] evt_taken,
                                      input logic repair_wait);
    logic ok;
    ok = 1'b1;
    if (may_alloc(kind) && (32'(miss_room) <= 32'(na))) ok = 1'b0;
    if (may_write(kind) && (32'(slot_room) <= 32'(nw) + 32'(repair_wait))) ok = 1'b0;
    if (may_write(kind) && (EVT_DEPTH - 32'(evt_taken) <= 32'(ne))) ok = 1'b0;
    return ok;
  endfunction

  // Ops to one line stay two cycles apart
  function automatic logic stall(input pipe_kind_e kind, input rcc_line_t line, input logic s1_valid,
                                 input pipe_kind_e s1_kind, input rcc_line_t s1_line);
    return s1_valid && (s1_kind != PK_SCRUB) && (kind != PK_SCRUB) && (line == s1_line);
  endfunction

  // Candidates
  always_comb begin
    part_row = (op_i.row & ~row_t'(PART_FIELD)) | row_t'(32'(part_q) << BYTE_W);
    gct_last_part = (op_i.op != RCC_INIT) || (32'(part_q) == GROUP_LINES - 1);

    gct_cand = '0;
    gct_cand.kind = (op_i.op == RCC_INIT) ? PK_INIT : PK_INC;
    gct_cand.bank = op_i.bank;
    gct_cand.row = op_i.row;
    gct_cand.line = line_of(op_i.bank, (op_i.op == RCC_INIT) ? part_row : op_i.row);
    gct_cand.set = set_of(op_i.bank, op_i.row);
    gct_cand.tag = tag_of(op_i.bank, op_i.row);
    gct_cand.value = op_i.init_value;
    gct_cand.ebit = op_i.epoch_bit;
    gct_cand.last_part = gct_last_part;

    fill_cand = '0;
    fill_cand.kind = PK_FILL;
    fill_cand.bank = miss_fill_bank;
    fill_cand.row = miss_fill_row;
    fill_cand.line = line_of(miss_fill_bank, miss_fill_row);
    fill_cand.set = set_of(miss_fill_bank, miss_fill_row);
    fill_cand.tag = tag_of(miss_fill_bank, miss_fill_row);
    fill_cand.ebit = miss_fill_ebit;
    fill_cand.midx = miss_fill_idx;

    dec_cand = '0;
    dec_cand.kind = PK_DEC;
    dec_cand.bank = dec_i.bank[RBANK_W-1:0];
    dec_cand.row = dec_i.row;
    dec_cand.line = line_of(dec_i.bank[RBANK_W-1:0], dec_i.row);
    dec_cand.set = set_of(dec_i.bank[RBANK_W-1:0], dec_i.row);
    dec_cand.tag = tag_of(dec_i.bank[RBANK_W-1:0], dec_i.row);
    dec_cand.value = dec_i.amount;
    dec_cand.epoch = dec_i.epoch;
    dec_cand.ebit = dec_i.epoch[0];

    scrub_cand = '0;
    scrub_cand.kind = PK_SCRUB;
    scrub_cand.set = scrub_set_q;
    scrub_cand.ebit = ebit_now;
  end

  logic [EVT_USED_W-1:0] evt_used;

  assign gct_ok = !sweep_q && op_valid_i && !stall(gct_cand.kind, gct_cand.line, s1_valid_q, s1_q.kind, s1_q.line) &&
      credits_ok(gct_cand.kind, inflight_alloc, inflight_write, inflight_event, miss_free_count,
                 wb_free_count, evt_used, wb_repair_valid);
  assign fill_ok = !sweep_q && miss_fill_valid && !stall(fill_cand.kind, fill_cand.line, s1_valid_q, s1_q.kind, s1_q.line) &&
      credits_ok(PK_FILL, inflight_alloc, inflight_write, inflight_event, miss_free_count,
                 wb_free_count, evt_used, wb_repair_valid);
  assign dec_ok = !sweep_q && dec_valid_i && !stall(dec_cand.kind, dec_cand.line, s1_valid_q, s1_q.kind, s1_q.line) &&
      credits_ok(PK_DEC, inflight_alloc, inflight_write, inflight_event, miss_free_count,
                 wb_free_count, evt_used, wb_repair_valid);
  assign scrub_ok = !sweep_q && scrub_q;

  // The GCT and the other sources take turns when both are ready
  always_comb begin
    take_gct = 1'b0;
    take_fill = 1'b0;
    take_dec = 1'b0;
    take_scrub = 1'b0;
    if (gct_ok && (gct_first_q || !(fill_ok || dec_ok || scrub_ok))) begin
      take_gct = 1'b1;
    end else if (fill_ok) begin
      take_fill = 1'b1;
    end else if (dec_ok) begin
      take_dec = 1'b1;
    end else if (scrub_ok) begin
      take_scrub = 1'b1;
    end
    issue = take_gct || take_fill || take_dec || take_scrub;
    issue_op = scrub_cand;
    if (take_gct) issue_op = gct_cand;
    if (take_fill) issue_op = fill_cand;
    if (take_dec) issue_op = dec_cand;
  end

  assign op_ready_o = take_gct && gct_last_part;
  assign dec_ready_o = take_dec;
  assign miss_fill_take = take_fill;

  // RAM ports: the sweep owns the write port until every set is invalid
  always_comb begin
    ram_re = issue && (issue_op.kind != PK_INIT);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
      scrub_q <= 1'b0;
      scrub_set_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      wprev_we_q <= '0;
      gct_first_q <= 1'b1;
      part_q <= '0;
      rot_q <= RCC_WAYS'(1);
    end else begin
      if (sweep_q) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        if (32'(sweep_set_q) == RCC_SETS - 1) begin
          sweep_q <= 1'b0;
        end
      end
      if (scrub_restart) begin
        scrub_q <= 1'b1;
        scrub_set_q <= '0;
      end else if (take_scrub) begin
        scrub_set_q <= scrub_set_q + 1'b1;
        if (32'(scrub_set_q) == RCC_SETS - 1) begin
          scrub_q <= 1'b0;
        end
      end
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      wprev_we_q <= sweep_q ? '0 : s2_we;
      if (take_gct) begin
        gct_first_q <= 1'b0;
      end else if (take_fill || take_dec || take_scrub) begin
        gct_first_q <= 1'b1;
      end
      if (take_gct && op_i.op == RCC_INIT) begin
        part_q <= gct_last_part ? '0 : part_q + 1'b1;
      end
      rot_q <= rot_next;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= issue_op;
    s1_read_q <= ram_re;
    s2_q <= s1_q;
    s2_act_q <= s1_act;
    s2_way_q <= s1_way;
    s2_err_q <= s1_err;
    s2_stale_q <= s1_stale;
    s2_ent_q <= s1_ent;
    s2_base_q <= s1_base;
    s2_incs_q <= miss_fill_incs;
    s2_victim_wb_q <= s1_victim.valid && (s1_victim.ebit == s1_q.ebit) && s1_victim.dirty &&
        !s1_victim_err && (s1_act != ACT_HIT);
    s2_victim_line_q <= line_of(s1_victim.tag[TAG_W-1-:RBANK_W], s1_victim_row);
    s2_victim_byte_q <= byte_of(s1_victim_row);
    s2_victim_count_q <= s1_victim.count;
    s2_midx_q <= (s1_act == ACT_MERGE) ? miss_row_idx : miss_line_owner;
    s2_wait_q <= s1_wait;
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
    .alloc_valid_i    (miss_alloc),
    .alloc_act_i      (s2_act_q),
    .alloc_bank_i     (s2_q.bank),
    .alloc_row_i      (s2_q.row),
    .alloc_ebit_i     (s2_q.ebit),
    .alloc_incs_i     ((s2_q.kind == PK_INC) ? count_t'(1) : count_t'(0)),
    .alloc_dec_i      ((s2_q.kind == PK_DEC) ? s2_q.value : count_t'(0)),
    .alloc_owner_i    (s2_midx_q),
    .alloc_wait_i     (s2_wait_q),
    .merge_valid_i    (miss_merge),
    .merge_idx_i      (s2_midx_q),
    .merge_inc_i      (s2_q.kind == PK_INC),
    .merge_amount_i   (s2_q.value),
    .done_valid_i     (miss_done),
    .done_idx_i       (s2_q.midx),
    .free_count_o     (miss_free_count),
    .fill_valid_o     (miss_fill_valid),
    .fill_idx_o       (miss_fill_idx),
    .fill_bank_o      (miss_fill_bank),
    .fill_row_o       (miss_fill_row),
    .fill_ebit_o      (miss_fill_ebit),
    .fill_take_i      (miss_fill_take),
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
    .loss_o          (wb_loss)
  );

  // ---------------------------------------------------------------------------
  // Count events and unresolved ACTs

  rcc_evt_t evt_in;
  rcc_evt_t evt_out;
  logic evt_push_ready;
  logic evt_pop;

  always_comb begin
    evt_in.evt.bank = bank_of(rank_t'(RANK), s2_q.bank[RBANK_W-1-:BG_W], s2_q.bank[BA_W-1:0]);
    evt_in.evt.row = s2_q.row;
    evt_in.evt.count = s2_event_count;
    evt_in.evt.epoch = epoch_i.epoch;
    evt_in.evt.table_row = 1'b0;
    evt_in.acts = s2_event_acts;
  end

  rhm_fifo #(
    .WIDTH($bits(rcc_evt_t)),
    .DEPTH(EVT_DEPTH)
  ) u_evt (
    .clk_i,
    .rst_ni,
    .flush_i    (1'b0),
    .in_valid_i (s2_event),
    .in_ready_o (evt_push_ready),
    .in_data_i  (evt_in),
    .out_valid_o(cnt_valid_o),
    .out_ready_i(cnt_ready_i),
    .out_data_o (evt_out),
    .count_o    (evt_used)
  );

  assign cnt_o = evt_out.evt;
  assign evt_pop = cnt_valid_o && cnt_ready_i;

  unres_t [BANKS_PER_RANK-1:0] unres_q;
  logic [BANKS_PER_RANK-1:0] unres_over;
  logic [BANKS_PER_RANK-1:0] unres_under;

  unres_t [BANKS_PER_RANK-1:0] unres_d;

  always_comb begin
    for (int b = 0; b < BANKS_PER_RANK; b++) begin
      logic [UNRES_CALC_W-1:0] up;
      logic [UNRES_CALC_W-1:0] down;
      up = UNRES_CALC_W'(unres_q[b]);
      down = '0;
      if (op_valid_i && op_ready_o && 32'(op_i.bank) == b) begin
        up = up + 1'b1;
      end
      if (evt_pop && 32'(evt_out.evt.bank[RBANK_W-1:0]) == b) begin
        down = down + UNRES_CALC_W'(evt_out.acts);
      end
      if (s2_resolve && 32'(s2_q.bank) == b) begin
        down = down + 1'b1;
      end
      if (miss_drop_valid && 32'(miss_drop_bank) == b) begin
        down = down + UNRES_CALC_W'(miss_drop_acts);
      end
      unres_under[b] = down > up;
      unres_over[b] = !unres_under[b] && (up - down > UNRES_MAX);
      if (unres_under[b]) begin
        unres_d[b] = '0;
      end else if (unres_over[b]) begin
        unres_d[b] = unres_t'(UNRES_MAX);
      end else begin
        unres_d[b] = unres_t'(up - down);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unres_q <= '0;
    end else begin
      unres_q <= unres_d;
    end
  end

  assign unres_o = unres_q;

  // ---------------------------------------------------------------------------
  // Reports

  assign stat_hit_o = s2_valid_q && !s2_drop && s2_is_access && (s2_act_q == ACT_HIT);
  assign stat_miss_o = s2_valid_q && !s2_drop && s2_is_access && (s2_act_q != ACT_HIT);
  assign err_parity_o = s2_valid_q && (s2_err_q != '0);
  assign loss_o = err_parity_o || wb_loss || (epoch_i.boundary && scrub_q);

  // ---------------------------------------------------------------------------
  // Assertions

  `RHM_ASSERT_HANDSHAKE(OpHandshake, op_valid_i, op_ready_o, op_i)
  `RHM_ASSERT_HANDSHAKE(DecHandshake, dec_valid_i, dec_ready_o, dec_i)
  `RHM_ASSERT_HANDSHAKE(CntHandshake, cnt_valid_o, cnt_ready_i, cnt_o)
  `RHM_ASSERT_IMPLY(EventHasRoom, s2_event, evt_push_ready)
  `RHM_ASSERT_IMPLY(NoReadySweeping, sweep_q, !op_ready_o && !dec_ready_o)
  `RHM_ASSERT_ONEHOT0(HitOnce, s1_hit & ~s1_err)
  `RHM_ASSERT_IMPLY(FillNotCached, s1_valid_q && s1_q.kind == PK_FILL && s1_q.ebit == ebit_now,
                    (s1_hit & ~s1_err) == '0)
  `RHM_ASSERT_IMPLY(SameLineApart, s1_valid_q && s2_valid_q && s1_q.kind != PK_SCRUB &&
                    s2_q.kind != PK_SCRUB, s1_q.line != s2_q.line)
  `RHM_ASSERT_IMPLY(AllocCredit, miss_alloc, miss_free_count != '0)
  `RHM_ASSERT_IMPLY(WriteCredit, wb_create, wb_free_count != '0)
  `RHM_ASSERT(UnresNoUnderflow, unres_under == '0)
  `RHM_ASSERT(UnresNoOverflow, unres_over == '0)
  `RHM_ASSERT_IMPLY(ScrubDoneByBoundary, epoch_i.boundary, !scrub_q)
  `RHM_ASSERT_KNOWN(OpReadyKnown, op_ready_o)
  `RHM_ASSERT_KNOWN(CntValidKnown, cnt_valid_o)
  `RHM_ASSERT_INIT(LinesCoverGroup, GROUP_LINES == 1 || GROUP_W == PART_W + BYTE_W)
  `RHM_ASSERT_INIT(SetBitsInRow, SET_W <= ROW_W)

endmodule
