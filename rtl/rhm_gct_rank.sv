// Group and table counters of one rank
//
// One fixed-latency pipeline (issue, read, update, write) serves ACTs,
// table-row decrements and the epoch scrub, and never stalls, because ACTs
// to a rank are at least two cycles apart and the other slots go to
// decrements and the scrub. The two writes that can race a read are
// forwarded, so back-to-back operations on one entry see each other. Hot-group
// ACTs wait in the RCC event FIFO. Table rows and their neighbors are counted
// exactly and their counts go to a FIFO of their own, with its own level, so
// they never queue behind a head stalled on the RCC.
`include "rhm_assert.svh"

module rhm_gct_rank
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_ram_pkg::*;
#(
    parameter int unsigned RANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // ACT to this rank, already filtered by enable
    input logic   act_valid_i,
    input src_e   act_src_i,
    input rbank_t act_bank_i,
    input row_t   act_row_i,

    // Decrement of a table row of this rank
    input  logic dec_valid_i,
    output logic dec_ready_o,
    input  dec_t dec_i,

    input epoch_info_t epoch_i,
    input thr_t thr_i,
    input row_t table_base_i,
    input logic [ROW_W:0] table_end_i,
    input row_t [NEIGHBOR_ROWS-1:0] neighbor_i,
    input logic [NEIGHBOR_ROWS-1:0] neighbor_valid_i,
    input logic seen_flush_i,
    input ram_err_inject_t inject_group_i,
    input ram_err_inject_t inject_table_i,
    input ram_err_inject_t inject_seen_i,

    output logic     rcc_valid_o,
    input  logic     rcc_ready_i,
    output rcc_op_t  rcc_op_o,
    output logic     cnt_valid_o,
    input  logic     cnt_ready_i,
    output cnt_evt_t cnt_o,
    output logic     fifo_hold_o,
    output logic     act_exact_o,

    // ACTs leaving custody: counted cold or lost, table event taken, RCC op taken
    output logic   cold_done_o,
    output rbank_t cold_bank_o,
    output src_e   cold_src_o,
    output logic   cold_exact_o,
    output logic   table_done_o,
    output rbank_t table_bank_o,
    output src_e   table_src_o,
    output logic   rcc_done_o,
    output rbank_t rcc_bank_o,
    output src_e   rcc_src_o,

    output logic parity_err_o,
    output logic corrected_o,
    output logic loss_local_o,
    output logic overflow_o,
    output logic loss_o,
    output logic flush_o,
    output logic hot_group_o
);

  // Entry space: group counters, one counter per table row of every bank, then
  // one per table neighbor of every bank
  localparam int unsigned NEIGHBOR_BASE = GROUPS_PER_RANK + TABLE_ROWS * BANKS_PER_RANK;
  localparam int unsigned NEIGHBOR_W = clog2_min1(NEIGHBOR_ROWS);
  localparam int unsigned ENTRIES = NEIGHBOR_BASE + NEIGHBOR_ROWS * BANKS_PER_RANK;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned SEEN_BITS = (INDEX_W > 6) ? 64 : (1 << (INDEX_W - 1));
  localparam int unsigned SEEN_SHIFT = $clog2(SEEN_BITS);
  localparam int unsigned SEEN_WORDS = (ENTRIES + SEEN_BITS - 1) / SEEN_BITS;
  localparam int unsigned SEEN_ADDR_W = clog2_min1(SEEN_WORDS);
  localparam int unsigned FIFO_COUNT_W = $clog2(EVT_FIFO_DEPTH + 1);
  localparam int unsigned HELD_W = FIFO_COUNT_W + 2;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SEEN_ADDR_W-1:0] seen_addr_t;
  typedef logic [SEEN_BITS-1:0] seen_word_t;
  typedef logic [1:0] epoch_low_t;
  typedef logic [HELD_W-1:0] held_t;

  typedef struct packed {
    logic   epoch_bit;
    logic   hot;
    count_t count;
  } entry_t;

  // A seen line lost to an uncorrectable error comes back empty and careful:
  // its entries that are not seen take the careful case until the second
  // boundary after the loss, as in fail-safe mode.
  typedef struct packed {
    logic       careful;
    epoch_low_t careful_epoch;
    seen_word_t bits;
  } seen_line_t;

  typedef enum logic [1:0] {
    OP_ACT   = 2'd0,
    OP_DEC   = 2'd1,
    OP_SCRUB = 2'd2
  } op_e;

  typedef struct packed {
    op_e op;
    logic exact;
    logic table_row;
    index_t index;
    src_e src;
    rbank_t bank;
    row_t row;
    count_t amount;
    epoch_t dec_epoch;
    job_id_t dec_id;
    logic failsafe;
  } op_t;

  typedef enum logic [1:0] {
    EVT_INC = 2'd0,
    EVT_INIT = 2'd1,
    EVT_INIT_INC = 2'd2
  } rcc_kind_e;

  typedef struct packed {
    rcc_kind_e kind;
    rbank_t bank;
    row_t row;
    count_t init_value;
    logic epoch_bit;
    src_e src;
  } rcc_entry_t;

  typedef struct packed {
    cnt_evt_t evt;
    logic is_act;
    src_e src;
  } table_entry_t;

  // Write and push stage, kept one more cycle for forwarding
  typedef struct packed {
    op_e op;
    logic exact;
    index_t index;
    src_e src;
    rbank_t bank;
    logic we;
    entry_t wdata;
    logic seen_we;
    logic seen_set;
    seen_line_t seen_wdata;
    logic rcc_push;
    rcc_entry_t rcc_entry;
    logic table_push;
    table_entry_t table_entry;
    logic cold_done;
    logic parity_err;
    logic corrected;
    logic loss_local;
  } result_t;

  typedef struct packed {
    logic we;
    entry_t wdata;
    logic seen_we;
    logic seen_set;
    seen_line_t seen_wdata;
  } written_t;

  function automatic seen_addr_t seen_addr(input index_t index);
    return seen_addr_t'(index >> SEEN_SHIFT);
  endfunction

  function automatic logic is_table_row(input row_t row, input row_t base,
                                        input logic [ROW_W:0] limit);
    return (row >= base) && ({1'b0, row} < limit);
  endfunction

  typedef logic [NEIGHBOR_W-1:0] neighbor_index_t;

  // Exact rows: the table rows and the table's neighbors
  typedef struct packed {
    logic exact;
    logic table_row;
    neighbor_index_t neighbor;
  } exact_t;

  function automatic exact_t exact_of(input row_t row, input row_t base,
                                      input logic [ROW_W:0] limit,
                                      input row_t [NEIGHBOR_ROWS-1:0] neighbor,
                                      input logic [NEIGHBOR_ROWS-1:0] neighbor_valid);
    exact_t found;
    found = '0;
    found.table_row = is_table_row(row, base, limit);
    found.exact = found.table_row;
    for (int index = 0; index < NEIGHBOR_ROWS; index++) begin
      if (neighbor_valid[index] && neighbor[index] == row) begin
        found.exact = 1'b1;
        found.neighbor = found.neighbor | neighbor_index_t'(index);
      end
    end
    return found;
  endfunction

  // The table base is aligned to TABLE_ROWS, so a table row's offset is its low bits
  function automatic index_t entry_index(input exact_t exact, input rbank_t bank, input row_t row);
    if (exact.table_row) begin
      return index_t'(GROUPS_PER_RANK) + index_t'({bank, row[TABLE_IDX_W-1:0]});
    end
    if (exact.exact) begin
      return index_t'(NEIGHBOR_BASE) + index_t'({bank, exact.neighbor});
    end
    return index_t'({bank, row[ROW_W-1:GROUP_W]});
  endfunction

  // Issue

  logic scrub_active_q;
  index_t scrub_ptr_q;
  logic dec_turn_q;
  logic hold_q;
  logic dec_room;
  logic take_dec;
  logic take_scrub;
  exact_t act_exact;
  exact_t dec_exact;
  op_t issue_op;
  logic issue_valid;
  held_t held_table_q;

  // Decrements make only count events of the table queue, so only its level
  // can refuse them
  assign dec_room = 32'(held_table_q) + 2 < TABLE_FIFO_WATERMARK;
  assign act_exact = exact_of(act_row_i, table_base_i, table_end_i, neighbor_i, neighbor_valid_i);
  assign dec_exact = exact_of(dec_i.row, table_base_i, table_end_i, neighbor_i, neighbor_valid_i);
  assign act_exact_o = act_exact.exact;

  always_comb begin
    take_dec   = 1'b0;
    take_scrub = 1'b0;
    if (!act_valid_i) begin
      if (dec_valid_i && dec_room && (dec_turn_q || !scrub_active_q)) begin
        take_dec = 1'b1;
      end else if (scrub_active_q) begin
        take_scrub = 1'b1;
      end
    end
  end

  assign dec_ready_o = take_dec;

  always_comb begin
    issue_op = '0;
    issue_valid = act_valid_i || take_dec || take_scrub;
    if (act_valid_i) begin
      issue_op.op = OP_ACT;
      issue_op.exact = act_exact.exact;
      issue_op.table_row = act_exact.table_row;
      issue_op.index = entry_index(act_exact, act_bank_i, act_row_i);
      issue_op.src = act_src_i;
      issue_op.bank = act_bank_i;
      issue_op.row = act_row_i;
      issue_op.failsafe = epoch_i.failsafe;
    end else if (take_dec) begin
      issue_op.op = OP_DEC;
      issue_op.exact = dec_exact.exact;
      issue_op.table_row = dec_exact.table_row;
      issue_op.bank = dec_i.bank[RBANK_W-1:0];
      issue_op.row = dec_i.row;
      issue_op.index = entry_index(dec_exact, issue_op.bank, dec_i.row);
      issue_op.amount = dec_i.amount;
      issue_op.dec_epoch = dec_i.epoch;
      issue_op.dec_id = dec_i.id;
    end else begin
      issue_op.op = OP_SCRUB;
      issue_op.index = scrub_ptr_q;
    end
  end

  // Scrub pointer, restarted at every boundary
  logic scrub_late;

  assign scrub_late = epoch_i.boundary && scrub_active_q;

  // Epoch and thresholds of the count. An ACT belongs to the epoch in force
  // EPOCH_LATENCY cycles after it is seen, where a boundary raised by a REF
  // seen in the same cycle would begin, so an ACT seen before the REF that
  // completes an epoch is counted in that epoch. The counting cycle may lie
  // later, and then both are delayed to it, together with the seen flush of
  // a late scrub, which belongs to the new epoch. The fail-safe level is not
  // delayed, because a loss must reach every ACT counted after it.
  epoch_t count_epoch;
  thr_t   count_thr;
  logic   count_late;

  if (GCT_EPOCH_DELAY == 0) begin : g_epoch_now
    assign count_epoch = epoch_i.epoch;
    assign count_thr   = thr_i;
    assign count_late  = scrub_late;
  end else begin : g_epoch_delay
    epoch_t [GCT_EPOCH_DELAY-1:0] epoch_q;
    thr_t   [GCT_EPOCH_DELAY-1:0] thr_q;
    logic   [GCT_EPOCH_DELAY-1:0] late_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q <= '0;
        thr_q   <= '0;
        late_q  <= '0;
      end else begin
        epoch_q[0] <= epoch_i.epoch;
        thr_q[0]   <= thr_i;
        late_q[0]  <= scrub_late;
        for (int stage = 1; stage < GCT_EPOCH_DELAY; stage++) begin
          epoch_q[stage] <= epoch_q[stage-1];
          thr_q[stage]   <= thr_q[stage-1];
          late_q[stage]  <= late_q[stage-1];
        end
      end
    end

    assign count_epoch = epoch_q[GCT_EPOCH_DELAY-1];
    assign count_thr   = thr_q[GCT_EPOCH_DELAY-1];
    assign count_late  = late_q[GCT_EPOCH_DELAY-1];
  end

  // A pass that did not finish may leave entries whose epoch bit aliases the
  // new epoch, so the seen state of this rank is dropped in the boundary
  // cycle itself, before any of them is counted. In fail-safe mode it is
  // kept. A seen entry was then counted after the fail-safe entry, and an
  // aliased one holds a count of an earlier epoch, never below the row's
  // count in the new one. Dropping it would restart the victim-refresh chains
  // through rows they have already mitigated.
  logic seen_flush;

  assign seen_flush = seen_flush_i || (count_late && !epoch_i.failsafe);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_active_q <= 1'b1;
      scrub_ptr_q <= '0;
      dec_turn_q <= 1'b0;
    end else begin
      if (epoch_i.boundary) begin
        scrub_active_q <= 1'b1;
        scrub_ptr_q <= '0;
      end else if (take_scrub) begin
        scrub_ptr_q <= scrub_ptr_q + 1'b1;
        if (scrub_ptr_q == index_t'(ENTRIES - 1)) begin
          scrub_active_q <= 1'b0;
        end
      end
      if (dec_valid_i && dec_room && scrub_active_q && !act_valid_i) begin
        dec_turn_q <= !dec_turn_q;
      end
    end
  end

  // Read stage

  logic read_valid_q;
  op_t  read_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      read_op_q <= issue_op;
    end
  end

  // Seen-word valid flags, cleared at once when the seen state is lost
  logic [SEEN_WORDS-1:0] seen_valid_q;
  seen_addr_t read_seen_addr;
  logic read_seen_valid;

  // A word past the end reads as invalid, since SEEN_WORDS need not be 2^n
  assign read_seen_addr  = seen_addr(read_op_q.index);
  assign read_seen_valid = (32'(read_seen_addr) < SEEN_WORDS) && seen_valid_q[read_seen_addr];

  // Address matches against the two operations ahead
  logic update_valid_q;
  op_t update_op_q;
  logic write_valid_q;
  result_t write_q;
  written_t last_q;
  logic match_write_d, match_write_q;
  logic match_last_d, match_last_q;
  logic seen_match_write_d, seen_match_write_q;
  logic seen_match_last_d, seen_match_last_q;
  logic seen_valid_d, seen_valid_flag_q;

  assign match_write_d = update_valid_q && (update_op_q.index == read_op_q.index);
  assign match_last_d = write_valid_q && (write_q.index == read_op_q.index);
  assign seen_match_write_d = update_valid_q && (seen_addr(update_op_q.index) == read_seen_addr);
  assign seen_match_last_d = write_valid_q && (seen_addr(write_q.index) == read_seen_addr);
  assign seen_valid_d = read_seen_valid && !seen_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      update_op_q <= read_op_q;
      match_write_q <= match_write_d;
      match_last_q <= match_last_d;
      seen_match_write_q <= seen_match_write_d;
      seen_match_last_q <= seen_match_last_d;
      seen_valid_flag_q <= seen_valid_d;
    end
  end

  // Arrays
  entry_t entry_rdata;
  logic entry_rcorr;
  logic entry_rerr;
  seen_line_t seen_rdata;
  logic seen_rcorr;
  logic seen_rerr;

  rhm_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(ENTRIES),
      .ECC  (1'b1)
  ) u_entry_ram (
      .clk_i,
      .rst_ni,
      .re_i        (read_valid_q),
      .raddr_i     (read_op_q.index),
      .rdata_o     (entry_rdata),
      .rcorr_o     (entry_rcorr),
      .rerr_o      (entry_rerr),
      .we_i        (write_valid_q && write_q.we),
      .waddr_i     (write_q.index),
      .wdata_i     (write_q.wdata),
      .err_inject_i(write_q.index >= index_t'(GROUPS_PER_RANK) ? inject_table_i : inject_group_i)
  );

  rhm_ram_1r1w #(
      .WIDTH($bits(seen_line_t)),
      .DEPTH(SEEN_WORDS),
      .ECC  (1'b1)
  ) u_seen_ram (
      .clk_i,
      .rst_ni,
      .re_i        (read_valid_q),
      .raddr_i     (seen_addr(read_op_q.index)),
      .rdata_o     (seen_rdata),
      .rcorr_o     (seen_rcorr),
      .rerr_o      (seen_rerr),
      .we_i        (write_valid_q && write_q.seen_we),
      .waddr_i     (seen_addr(write_q.index)),
      .wdata_i     (write_q.seen_wdata),
      .err_inject_i(inject_seen_i)
  );

  // Update stage

  entry_t entry;
  logic entry_from_ram;
  logic entry_err;
  seen_line_t seen_line;
  logic seen_from_ram;
  logic seen_word_err;
  logic seen;
  logic stale;
  logic failsafe;
  logic cur_bit;
  epoch_low_t epoch_low;
  count_t near_due;
  result_t result;

  // An ACT seen in fail-safe mode is counted in it even if a cold-boot exit
  // drops the level before the ACT reaches this stage. The level of this
  // cycle still counts, so a fail-safe entry behind the ACT is not missed.
  assign cur_bit   = count_epoch[0];
  assign epoch_low = epoch_low_t'(count_epoch);
  assign failsafe  = update_op_q.failsafe || epoch_i.failsafe;
  assign near_due  = (count_thr.t_h == '0) ? '0 : count_thr.t_h - 1'b1;

  // Forwarding: the write stage is newer than the last write. Only words
  // taken from the arrays carry their error flags.
  always_comb begin
    entry_from_ram = 1'b0;
    if (match_write_q && write_q.we) begin
      entry = write_q.wdata;
    end else if (match_last_q && last_q.we) begin
      entry = last_q.wdata;
    end else begin
      entry = entry_rdata;
      entry_from_ram = 1'b1;
    end

    seen_from_ram = 1'b0;
    if (seen_match_write_q && write_q.seen_we) begin
      seen_line = write_q.seen_set ? write_q.seen_wdata : '0;
    end else if (seen_match_last_q && last_q.seen_we) begin
      seen_line = last_q.seen_set ? last_q.seen_wdata : '0;
    end else if (seen_valid_flag_q) begin
      seen_line = seen_rdata;
      seen_from_ram = 1'b1;
    end else begin
      seen_line = '0;
    end
  end

  assign entry_err = entry_from_ram && entry_rerr;
  assign seen_word_err = seen_from_ram && seen_rerr;

  // The operation in the update stage during a flush already sees the
  // cleared state, so its own seen write stands and starts a fresh word.
  seen_line_t seen_current;
  epoch_low_t careful_age;
  logic careful_window;
  logic line_expired;

  assign seen_current = seen_flush ? '0 : seen_line;
  assign seen = seen_current.bits[update_op_q.index[SEEN_SHIFT-1:0]];
  assign stale = entry.epoch_bit != cur_bit;
  assign careful_age = epoch_low - seen_current.careful_epoch;
  assign careful_window = careful_age <= epoch_low_t'(1);
  assign line_expired = seen_current.careful && !careful_window;

  logic seen_corrected;

  assign seen_corrected = seen_from_ram && seen_rcorr && !seen_flush;

  // The seen bit, the seen word's error flag and the line's careful flag come
  // last, after the word's correction, so the result is worked out for each of
  // their four cases (word lost, entry seen, entry not seen in a careful line,
  // entry not seen otherwise) and only picked by them.
  logic line_careful;

  assign line_careful = seen_current.careful && careful_window;

  result_t [3:0] outcomes;

  for (genvar case_index = 0; case_index < 4; case_index++) begin : g_case
    localparam logic WORD_ERR = case_index == 0;
    localparam logic SEEN_BIT = case_index == 1;
    localparam logic LINE_CAREFUL = case_index == 2;

    // Corrected words are written back by every operation. An entry that is
    // not seen is left out, because its contents are never used and the scrub
    // rewrites it.
    logic entry_corrected;
    seen_line_t seen_repaired;
    result_t outcome;

    assign entry_corrected = entry_from_ram && entry_rcorr && SEEN_BIT && !WORD_ERR;

    // Seen line to write back: emptied and careful after an uncorrectable
    // error, and without an expired careful flag
    always_comb begin
      seen_repaired = seen_current;
      if (WORD_ERR) begin
        seen_repaired = '0;
        seen_repaired.careful = 1'b1;
        seen_repaired.careful_epoch = epoch_low;
      end else if (line_expired) begin
        seen_repaired.careful = 1'b0;
      end
    end

    always_comb begin
      logic careful;
      logic trusted;
      logic [COUNT_W:0] trusted_next;
      logic [COUNT_W:0] careful_next;
      logic [COUNT_W:0] count_next;
      logic trusted_reach;
      logic idle_reach;
      logic dec_apply;
      count_t dec_count;

      outcome = '0;
      outcome.op = update_op_q.op;
      outcome.exact = update_op_q.exact;
      outcome.index = update_op_q.index;
      outcome.src = update_op_q.src;
      outcome.bank = update_op_q.bank;

      // A seen entry with an uncorrectable error, any entry of a seen line with
      // one, and an entry that is not seen in fail-safe mode or in a careful
      // line, is taken as hot at t_h - 1.
      careful = WORD_ERR || (SEEN_BIT && entry_err) || ((failsafe || LINE_CAREFUL) && !SEEN_BIT);
      trusted = SEEN_BIT && !entry_err && !WORD_ERR && !stale;
      trusted_next = {1'b0, entry.count} + 1'b1;
      careful_next = {1'b0, near_due} + 1'b1;
      trusted_reach = trusted_next >= {1'b0, count_thr.t_g};
      idle_reach = (COUNT_W + 1)'(1) >= {1'b0, count_thr.t_g};
      count_next = trusted ? trusted_next : (COUNT_W + 1)'(1);
      dec_apply = 1'b0;
      dec_count = '0;

      outcome.parity_err = WORD_ERR || (SEEN_BIT && entry_err);
      outcome.corrected = entry_corrected || seen_corrected;

      outcome.rcc_entry.bank = update_op_q.bank;
      outcome.rcc_entry.row = update_op_q.row;
      outcome.rcc_entry.epoch_bit = cur_bit;
      outcome.rcc_entry.src = update_op_q.src;
      outcome.table_entry.evt.bank = bank_t'({rank_t'(RANK), update_op_q.bank});
      outcome.table_entry.evt.row = update_op_q.row;
      outcome.table_entry.evt.epoch = count_epoch;
      outcome.table_entry.evt.table_row = update_op_q.table_row;
      outcome.table_entry.evt.exact = 1'b1;
      outcome.table_entry.src = update_op_q.src;

      case (update_op_q.op)
        OP_ACT: begin
          outcome.loss_local = WORD_ERR || (SEEN_BIT && entry_err);
          outcome.we = 1'b1;
          outcome.seen_we = 1'b1;
          outcome.seen_set = 1'b1;
          outcome.seen_wdata = seen_repaired;
          outcome.seen_wdata.bits[update_op_q.index[SEEN_SHIFT-1:0]] = 1'b1;
          outcome.wdata.epoch_bit = cur_bit;
          if (update_op_q.exact) begin
            if (careful) begin
              count_next = careful_next;
            end
            if (count_next > (COUNT_W + 1)'(COUNT_MAX)) begin
              count_next = (COUNT_W + 1)'(COUNT_MAX);
            end
            outcome.wdata.count = count_next[COUNT_W-1:0];
            outcome.table_push = 1'b1;
            outcome.table_entry.is_act = 1'b1;
            outcome.table_entry.evt.count = count_next[COUNT_W-1:0];
          end else if (careful) begin
            outcome.wdata.hot = 1'b1;
            outcome.wdata.count = count_thr.t_g;
            outcome.rcc_push = 1'b1;
            outcome.rcc_entry.kind = EVT_INIT_INC;
            outcome.rcc_entry.init_value = near_due;
          end else if (trusted && entry.hot) begin
            outcome.wdata.hot = 1'b1;
            outcome.wdata.count = entry.count;
            outcome.rcc_push = 1'b1;
            outcome.rcc_entry.kind = EVT_INC;
          end else if (trusted ? trusted_reach : idle_reach) begin
            outcome.wdata.hot = 1'b1;
            outcome.wdata.count = count_thr.t_g;
            outcome.rcc_push = 1'b1;
            outcome.rcc_entry.kind = EVT_INIT;
            outcome.rcc_entry.init_value = count_thr.t_g;
          end else begin
            outcome.wdata.count = count_next[COUNT_W-1:0];
            outcome.cold_done   = 1'b1;
          end
        end

        OP_DEC: begin
          // Only a counted entry of the same epoch loses the amount. Every
          // decrement is acknowledged in the table queue, with the new count
          // when it changes one and alone otherwise.
          dec_apply = update_op_q.exact && trusted && (update_op_q.dec_epoch == count_epoch);
          dec_count = (entry.count > update_op_q.amount) ? entry.count - update_op_q.amount : '0;
          outcome.wdata = entry;
          outcome.table_push = 1'b1;
          outcome.table_entry.evt.epoch = update_op_q.dec_epoch;
          outcome.table_entry.evt.ack = job_mask_t'(1) << update_op_q.dec_id;
          if (dec_apply && (dec_count != entry.count)) begin
            outcome.we = 1'b1;
            outcome.wdata.epoch_bit = cur_bit;
            outcome.wdata.count = dec_count;
            outcome.table_entry.evt.count = dec_count;
          end else begin
            outcome.we = entry_corrected;
            outcome.table_entry.evt.ack_only = 1'b1;
          end
        end

        default: begin
          // Scrub: an entry never seen since the last loss, or one of an
          // earlier epoch, restarts at zero. A seen entry with an uncorrectable
          // error is left for its next ACT.
          outcome.wdata = entry;
          if ((!SEEN_BIT && !WORD_ERR) || (!entry_err && stale)) begin
            outcome.we = 1'b1;
            outcome.wdata = '0;
            outcome.wdata.epoch_bit = cur_bit;
          end else if (entry_corrected) begin
            outcome.we = 1'b1;
          end
        end
      endcase

      // A decrement or the scrub writes its seen line only to mend it
      if ((update_op_q.op != OP_ACT) && seen_from_ram && !seen_flush &&
          (WORD_ERR || seen_corrected || line_expired)) begin
        outcome.seen_we = 1'b1;
        outcome.seen_set = 1'b1;
        outcome.seen_wdata = seen_repaired;
        outcome.loss_local = WORD_ERR;
      end
    end

    assign outcomes[case_index] = outcome;
  end

  // The seen bit is the last to settle, so the word error and the careful
  // flag pick first and the seen bit picks between their results. The seen
  // line written back does not depend on the seen bit, so it skips that pick.
  result_t result_seen;
  result_t result_unseen;

  always_comb begin
    result_seen = outcomes[1];
    result_unseen = line_careful ? outcomes[2] : outcomes[3];
    result_unseen.seen_we = outcomes[1].seen_we;
    result_unseen.seen_set = outcomes[1].seen_set;
    result_unseen.seen_wdata = outcomes[1].seen_wdata;
    if (seen_word_err) begin
      result_seen = outcomes[0];
      result_unseen = outcomes[0];
    end
    result = seen ? result_seen : result_unseen;
  end

  for (genvar case_index = 2; case_index < 4; case_index++) begin : g_case_check
    `RHM_ASSERT_IMPLY(SeenLineSameCases, update_valid_q,
                      outcomes[1].seen_we == outcomes[case_index].seen_we &&
                      outcomes[1].seen_set == outcomes[case_index].seen_set &&
                      outcomes[1].seen_wdata == outcomes[case_index].seen_wdata)
  end

  // Write stage

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= update_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_q) begin
      write_q.op <= result.op;
      write_q.exact <= result.exact;
      write_q.index <= result.index;
      write_q.src <= result.src;
      write_q.bank <= result.bank;
      write_q.we <= result.we;
      write_q.wdata <= result.wdata;
      write_q.seen_we <= result.seen_we;
      write_q.seen_set <= result.seen_set;
      write_q.seen_wdata <= result.seen_wdata;
      write_q.rcc_push <= result.rcc_push;
      write_q.rcc_entry <= result.rcc_entry;
      write_q.table_push <= result.table_push;
      write_q.table_entry <= result.table_entry;
      write_q.cold_done <= result.cold_done;
      write_q.parity_err <= result.parity_err;
      write_q.corrected <= result.corrected;
      write_q.loss_local <= result.loss_local;
    end
    if (write_valid_q) begin
      last_q.we <= write_q.we;
      last_q.wdata <= write_q.wdata;
      last_q.seen_we <= write_q.seen_we;
      last_q.seen_set <= write_q.seen_set && !seen_flush;
      last_q.seen_wdata <= write_q.seen_wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= '0;
    end else if (seen_flush) begin
      seen_valid_q <= '0;
    end else if (write_valid_q && write_q.seen_we && write_q.seen_set) begin
      seen_valid_q[seen_addr(write_q.index)] <= 1'b1;
    end
  end

  // Event FIFOs
  logic rcc_push;
  logic rcc_in_ready;
  logic rcc_out_valid;
  logic rcc_pop;
  rcc_entry_t rcc_head;
  logic [FIFO_COUNT_W-1:0] rcc_count;
  logic table_push;
  logic table_in_ready;
  logic table_out_valid;
  logic table_pop;
  table_entry_t table_head;
  logic [FIFO_COUNT_W-1:0] table_count;
  logic rcc_lost;
  logic table_lost;

  assign rcc_push   = write_valid_q && write_q.rcc_push && rcc_in_ready;
  assign table_push = write_valid_q && write_q.table_push && table_in_ready;
  assign rcc_lost   = write_valid_q && write_q.rcc_push && !rcc_in_ready;
  assign table_lost = write_valid_q && write_q.table_push && !table_in_ready;

  rhm_fifo #(
      .WIDTH($bits(rcc_entry_t)),
      .DEPTH(EVT_FIFO_DEPTH)
  ) u_rcc_fifo (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .in_valid_i (rcc_push),
      .in_ready_o (rcc_in_ready),
      .in_data_i  (write_q.rcc_entry),
      .out_valid_o(rcc_out_valid),
      .out_ready_i(rcc_pop),
      .out_data_o (rcc_head),
      .count_o    (rcc_count)
  );

  // The table queue's head goes straight into the queue's intake arithmetic,
  // so it is taken from a register rather than from the read mux. The RCC
  // queue keeps the mux, because its ready comes too late for the head
  // register's pick.
  rhm_fifo #(
      .WIDTH($bits(table_entry_t)),
      .DEPTH(EVT_FIFO_DEPTH),
      .HEAD_REG(1'b1)
  ) u_table_fifo (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .in_valid_i (table_push),
      .in_ready_o (table_in_ready),
      .in_data_i  (write_q.table_entry),
      .out_valid_o(table_out_valid),
      .out_ready_i(table_pop),
      .out_data_o (table_head),
      .count_o    (table_count)
  );

  // RCC stream: a fail-safe entry goes out as INIT, then INC
  logic init_sent_q;
  logic rcc_first_of_two;

  assign rcc_first_of_two = (rcc_head.kind == EVT_INIT_INC) && !init_sent_q;
  assign rcc_valid_o = rcc_out_valid;
  assign rcc_pop = rcc_out_valid && rcc_ready_i && !rcc_first_of_two;

  always_comb begin
    rcc_op_o = '0;
    rcc_op_o.bank = rcc_head.bank;
    rcc_op_o.row = rcc_head.row;
    rcc_op_o.epoch_bit = rcc_head.epoch_bit;
    if ((rcc_head.kind == EVT_INIT) || rcc_first_of_two) begin
      rcc_op_o.op = RCC_INIT;
      rcc_op_o.init_value = rcc_head.init_value;
    end else begin
      rcc_op_o.op = RCC_INC;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_sent_q <= 1'b0;
    end else if (rcc_pop) begin
      init_sent_q <= 1'b0;
    end else if (rcc_out_valid && rcc_ready_i && rcc_first_of_two) begin
      init_sent_q <= 1'b1;
    end
  end

  assign cnt_valid_o = table_out_valid;
  assign cnt_o = table_head.evt;
  assign table_pop = table_out_valid && cnt_ready_i;

  // Occupancy for the hold, per queue: every ACT or decrement in the pipeline
  // counts as if it were already in the queue it is headed for
  held_t held_rcc;
  held_t held_table;
  logic  read_rcc;
  logic  read_table;
  logic  update_rcc;
  logic  update_table;
  logic  write_rcc;
  logic  write_table;

  assign read_rcc = read_valid_q && (read_op_q.op == OP_ACT) && !read_op_q.exact;
  assign read_table = read_valid_q && (read_op_q.op != OP_SCRUB) && !read_rcc;
  assign update_rcc = update_valid_q && (update_op_q.op == OP_ACT) && !update_op_q.exact;
  assign update_table = update_valid_q && (update_op_q.op != OP_SCRUB) && !update_rcc;
  assign write_rcc = write_valid_q && (write_q.op == OP_ACT) && !write_q.exact;
  assign write_table = write_valid_q && (write_q.op != OP_SCRUB) && !write_rcc;

  always_comb begin
    held_rcc = held_t'(rcc_count) + held_t'(read_rcc) + held_t'(update_rcc) + held_t'(write_rcc);
    held_table = held_t'(table_count) + held_t'(read_table) + held_t'(update_table) +
        held_t'(write_table);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_table_q <= '0;
      hold_q <= 1'b0;
    end else begin
      held_table_q <= held_table;
      hold_q <= (32'(held_rcc) >= EVT_FIFO_WATERMARK) ||
          (32'(held_table) >= TABLE_FIFO_WATERMARK);
    end
  end

  assign fifo_hold_o = hold_q;

  // Custody and reports
  assign cold_done_o = write_valid_q && (write_q.op == OP_ACT) &&
      (write_q.cold_done || rcc_lost || table_lost);
  assign cold_bank_o = write_q.bank;
  assign cold_src_o = write_q.src;
  assign cold_exact_o = write_q.exact;
  assign table_done_o = table_pop && table_head.is_act;
  assign table_bank_o = table_head.evt.bank[RBANK_W-1:0];
  assign table_src_o = table_head.src;
  assign rcc_done_o = rcc_pop;
  assign rcc_bank_o = rcc_head.bank;
  assign rcc_src_o = rcc_head.src;

  assign parity_err_o = write_valid_q && write_q.parity_err;
  assign corrected_o = write_valid_q && write_q.corrected;
  assign loss_local_o = write_valid_q && write_q.loss_local;
  assign overflow_o = rcc_lost || table_lost;
  assign loss_o = overflow_o || scrub_late;
  assign flush_o = overflow_o;
  assign hot_group_o = rcc_push && (write_q.rcc_entry.kind != EVT_INC);

  logic unused_dec;
  assign unused_dec = ^{dec_i.bank, epoch_i.self_refresh, epoch_i.failsafe_entry,
                        epoch_i.power_down, count_thr.t_rh, count_thr.slack, count_thr.n_pro,
                        count_thr.blast2};

  // Invariants
  `RHM_ASSERT_INIT(TableRowsPow2, (1 << TABLE_IDX_W) == TABLE_ROWS)
  `RHM_ASSERT_INIT(WatermarkFits, EVT_FIFO_WATERMARK < EVT_FIFO_DEPTH)
  `RHM_ASSERT_INIT(EpochBeforeCount, GCT_COUNT_LATENCY >= EPOCH_LATENCY)
  `RHM_ASSERT_IMPLY(CountLatency, update_valid_q && (update_op_q.op == OP_ACT),
                    $past(act_valid_i, GCT_COUNT_LATENCY))
  `RHM_ASSERT(ActSpacing, !(act_valid_i && read_valid_q && (read_op_q.op == OP_ACT)))
  `RHM_ASSERT(NoRccOverflow, !rcc_lost)
  `RHM_ASSERT(NoTableOverflow, !table_lost)
  `RHM_ASSERT_INIT(TableWatermarkFits, TABLE_FIFO_WATERMARK > 2)
  `RHM_ASSERT(HeldRccInRange, 32'(held_rcc) <= EVT_FIFO_DEPTH)
  `RHM_ASSERT(HeldTableInRange, 32'(held_table) <= EVT_FIFO_DEPTH)
  `RHM_ASSERT_IMPLY(DecOnlyExactRows, dec_valid_i && dec_ready_o, dec_exact.exact)
  `RHM_ASSERT_IMPLY(DecAcknowledged, write_valid_q && write_q.op == OP_DEC,
                    write_q.table_push && $onehot(write_q.table_entry.evt.ack))
  `RHM_ASSERT_HANDSHAKE(RccHandshake, rcc_valid_o, rcc_ready_i, rcc_op_o)
  `RHM_ASSERT_HANDSHAKE(CntHandshake, cnt_valid_o, cnt_ready_i, cnt_o)
  `RHM_ASSERT_KNOWN(RccValidKnown, rcc_valid_o)
  `RHM_ASSERT_KNOWN(CntValidKnown, cnt_valid_o)
  `RHM_ASSERT_KNOWN(HoldKnown, fifo_hold_o)
  `RHM_COVER(CoverForwardWrite, update_valid_q && match_write_q && write_q.we)
  `RHM_COVER(CoverForwardLast, update_valid_q && match_last_q && last_q.we)
  `RHM_COVER(CoverInitInc, rcc_valid_o && rcc_ready_i && rcc_first_of_two)
  `RHM_COVER(CoverHold, fifo_hold_o)
  `RHM_COVER(CoverScrubLate, scrub_late)

endmodule
