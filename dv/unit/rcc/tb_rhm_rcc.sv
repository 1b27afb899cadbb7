// rhm_rcc against an independent row-count model and a behavioral metadata responder
//
// TB_TEST picks the scenario and +seed=N the random stream. The model keeps,
// per row and epoch, every estimate the row may have after each accepted
// operation; each count event must match one of them, in order.

`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST random_mix
`endif

module tb_rhm_rcc;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import tb_rhm_rcc_pkg::*;

  localparam int unsigned ROWS_LINE = RCT_ROWS_PER_LINE;
  localparam int unsigned LINES_PER_BANK = ROWS_PER_BANK / ROWS_LINE;
  localparam int unsigned WORDS_LINE = LINE_BITS / 32;
  localparam int unsigned QUIET_CYCLES = 400;
  localparam int unsigned MISS_PER_RANK = MISS_ENTRIES / NUM_RANKS;
  localparam int unsigned SLOTS_PER_RANK = (MISS_PER_RANK >= 8) ? 8 : 4;
  localparam int unsigned CTAG_IDX_W = $clog2(
      (MISS_PER_RANK > SLOTS_PER_RANK) ? MISS_PER_RANK : SLOTS_PER_RANK
  );
  localparam int unsigned CTAG_SPACE = 1 << (CTAG_IDX_W + RANK_W + 1);

  // Clock, reset and the unit

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  epoch_info_t epoch_info;
  thr_t thr;
  static_cfg_t cfg;
  logic [NUM_RANKS-1:0] op_valid;
  logic [NUM_RANKS-1:0] op_ready;
  rcc_op_t [NUM_RANKS-1:0] op;
  logic [NUM_RANKS-1:0] cnt_valid;
  logic [NUM_RANKS-1:0] cnt_ready;
  cnt_evt_t [NUM_RANKS-1:0] cnt;
  logic dec_valid;
  logic dec_ready;
  dec_t dec;
  logic mreq_valid;
  logic mreq_ready;
  meta_creq_t mreq;
  logic mrsp_valid;
  logic mrsp_ready;
  meta_crsp_t mrsp;
  unres_t [NUM_BANKS-1:0] unres;
  ram_inject_t ram_inject;
  loss_vec_t loss;
  logic scrub;
  err_vec_t err;
  stat_vec_t stat;

  rhm_rcc dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .epoch_i         (epoch_info),
      .thr_i           (thr),
      .cfg_i           (cfg),
      .op_valid_i      (op_valid),
      .op_ready_o      (op_ready),
      .op_i            (op),
      .cnt_valid_o     (cnt_valid),
      .cnt_ready_i     (cnt_ready),
      .cnt_o           (cnt),
      .dec_valid_i     (dec_valid),
      .dec_ready_o     (dec_ready),
      .dec_i           (dec),
      .meta_req_valid_o(mreq_valid),
      .meta_req_ready_i(mreq_ready),
      .meta_req_o      (mreq),
      .meta_rsp_valid_i(mrsp_valid),
      .meta_rsp_ready_o(mrsp_ready),
      .meta_rsp_i      (mrsp),
      .unres_o         (unres),
      .ram_inject_i    (ram_inject),
      .loss_o          (loss),
      .scrub_o         (scrub),
      .err_o           (err),
      .stat_o          (stat)
  );

  // The rank that reports a parity error and the set it was read from
  logic [NUM_RANKS-1:0] par_err;
  logic [NUM_RANKS-1:0][RCC_SET_W-1:0] par_set;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_par
    assign par_err[r] = dut.g_rank[r].u_rank.err_parity_o;
    assign par_set[r] = dut.g_rank[r].u_rank.s2_q.set;
  end

  // Test state

  string test_name;
  int unsigned seed;
  longint cycle;
  // About 6 s of simulation; the longest test needs about 120,000 cycles
  longint watchdog_limit = 400000;
  // Longest wait with work left: the held writes and reads of the directed
  // cases last at most a few thousand cycles
  localparam int STUCK_LIMIT = 20000;
  int stuck_cycles;
  int errors;

  // Traffic knobs
  bit gen_on;
  int gap_min[NUM_RANKS];
  int gap_pct;
  int queue_max;
  int careful_pct;
  int burst_pct;
  int dec_pct;
  int dec_old_pct;
  int dec_odd_pct;
  int cnt_ready_pct;
  int mreq_ready_pct;
  int rd_lat_min, rd_lat_max;
  int wr_lat_min, wr_lat_max;
  int rd_err_pct;
  int wr_err_pct;
  crsp_status_e err_classes[$];
  crsp_status_e force_rd[$];
  crsp_status_e force_wr[$];
  longint hold_write[longint];
  bit hold_all_writes;
  int cnt_stall;
  int mreq_stall;

  // Row pools per rank, as row keys
  longint pool[NUM_RANKS][$];

  // Per-rank operation queues of the stand-in GCT
  rcc_op_t op_queue[NUM_RANKS][$];
  bit careful_queue[NUM_RANKS][$];
  longint next_op_cycle[NUM_RANKS];
  bit op_careful[NUM_RANKS];
  bit hot[longint];
  dec_t dec_queue[$];

  // Model
  // A decrement is judged in S2, two cycles after it is taken, against the
  // epoch the cache registered one cycle late. A boundary in the cycle after
  // it is taken therefore drops it. The model applies it in that cycle, still
  // ahead of any op of its line, because S0 holds such an op back while the
  // decrement is in S1.
  localparam int DEC_JUDGED_CYCLES = 1;
  typedef struct {
    dec_t   value;
    longint taken;
  } dec_flight_t;
  dec_flight_t dec_flight[$];
  int cur_epoch;
  int prev_epoch;
  bit prev_valid;
  // t_h of the previous epoch, the count of a late increment reported due
  int prev_t_h;
  // Late increments of the previous epoch that no event has answered yet
  longint late_inc[longint];
  int late_incs;
  int late_events;
  tb_row rows[longint];
  tb_row prev_rows[longint];
  int dispatch[longint];
  longint last_event_cycle[longint];
  int prev_dispatch[longint];
  int bank_bound[NUM_BANKS];
  int bound_hist[2][NUM_BANKS];

  // Responder
  class tb_req;
    meta_creq_t req;
    longint key;
    longint due;
    longint seq;
    longint at;
    int epoch;
  endclass
  tb_req outstanding[$];
  logic [LINE_BITS-1:0] mem[longint];
  longint req_seq;
  tb_req rsp_req;
  crsp_status_e rsp_status;
  longint reads_of_line[longint];
  bit repairing[longint];
  bit hold_read[longint];
  tb_req write_log[$];
  int ctag_idx_w = CTAG_IDX_W;
  bit rsp_stray;
  int stray_pct;
  bit fast_rsp;
  logic [META_CTAG_W-1:0] stray_tags[$];
  int fail_writes[longint];
  int loss_expected;
  int scrub_losses;
  bit cold_ok;
  int decs_current;
  bit rsp_ready_seen;
  bit rsp_ready_reported;
  longint last_rsp_cycle;
  crsp_status_e last_rsp_status;
  longint reset_end;
  longint rsp_taken;
  bit rst_prev;
  bit rsp_late_reported;
  bit reset_ready_reported;

  // Statistics and pulse counts
  int ops_accepted;
  int ops_dropped;
  int incs_accepted;
  int decs_accepted;
  int events_accepted;
  int reads;
  int writes;
  int rd_errors;
  int wr_errors;
  int hits;
  int misses;
  int parity_pulses;
  int corrected_pulses;
  int local_pulses;
  int single_inject_used;
  int line_pulses;
  int loss_pulses;
  int op_stall_cycles;
  int op_offer_cycles;
  bit measure;
  int ram_inject_used;
  // Sets of this epoch that lost a count, per rank: a miss there restarts
  // from t_h - 1
  bit careful_set[NUM_RANKS][int];
  bit reset_reported;
  longint trace_from = -1;

  // Handshake history of the outputs
  logic [NUM_RANKS-1:0] cnt_wait;
  // Longest scrub pass after the cycle the cache sees a boundary: S0 gives the
  // scrub at least every fourth cycle
  localparam int unsigned RCC_SCRUB_CYCLES = 4 * RCC_SETS;
  longint scrub_from;
  bit scrub_reported;
  int scrub_longest;
  cnt_evt_t [NUM_RANKS-1:0] cnt_prev;
  logic mreq_wait;
  meta_creq_t mreq_prev;

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors >= 8) $fatal(1, "tb_rhm_rcc: too many failures");
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Addresses

  function automatic longint row_key(int rank, int rbank, int row);
    return (longint'(rank) << (RBANK_W + ROW_W)) | (longint'(rbank) << ROW_W) | longint'(row);
  endfunction

  function automatic int key_rank(longint key);
    return int'(key >> (RBANK_W + ROW_W));
  endfunction

  function automatic int key_rbank(longint key);
    return int'((key >> ROW_W) & ((1 << RBANK_W) - 1));
  endfunction

  function automatic int key_row(longint key);
    return int'(key & ((1 << ROW_W) - 1));
  endfunction

  function automatic int key_bank(longint key);
    return key_rank(key) * BANKS_PER_RANK + key_rbank(key);
  endfunction

  function automatic longint group_key(longint key);
    return key >> GROUP_W;
  endfunction

  // An RCT line: the bank's own table rows, one byte per row
  function automatic line_addr_t rct_line(int rank, int rbank, int row);
    line_addr_t addr;
    int index;
    index = row / ROWS_LINE;
    addr.rank = rank_t'(rank);
    {addr.bg, addr.ba} = rbank_t'(rbank);
    addr.row = row_t'(int'(cfg.table_base) + RCT_ROW_OFFSET + index / LINES_PER_ROW);
    addr.col = col_t'(index % LINES_PER_ROW);
    return addr;
  endfunction

  function automatic longint line_key_of(longint key);
    return longint'(rct_line(key_rank(key), key_rbank(key), key_row(key)));
  endfunction

  // First row key of an RCT line, or -1 outside the RCT
  function automatic longint line_first_row(line_addr_t addr);
    int index;
    if (int'(addr.row) < int'(cfg.table_base) + RCT_ROW_OFFSET ||
        int'(addr.row) >= int'(cfg.table_base) + RCT_ROW_OFFSET + RCT_DRAM_ROWS) begin
      return -1;
    end
    index = (int'(addr.row) - int'(cfg.table_base) - RCT_ROW_OFFSET) * LINES_PER_ROW + int'(addr.col);
    if (index >= LINES_PER_BANK) return -1;
    return row_key(int'(addr.rank), int'({addr.bg, addr.ba}), index * ROWS_LINE);
  endfunction

  // Set: low row bits XOR the bank in the top set bits
  function automatic int set_of(int rbank, int row);
    int bank_bits;
    bank_bits = ((rbank << RCC_SET_W) >> RBANK_W) & (RCC_SETS - 1);
    return (row & (RCC_SETS - 1)) ^ bank_bits;
  endfunction

  function automatic bit table_row(int row);
    return row >= int'(cfg.table_base) && row < int'(cfg.table_base) + TABLE_ROWS;
  endfunction

  function automatic logic [LINE_BITS-1:0] random_line();
    logic [LINE_BITS-1:0] line;
    for (int i = 0; i < WORDS_LINE; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  function automatic logic [LINE_BITS-1:0] mem_line(longint key);
    if (!mem.exists(key)) mem[key] = random_line();
    return mem[key];
  endfunction

  function automatic int mem_count(longint key);
    logic [LINE_BITS-1:0] line;
    line = mem_line(line_key_of(key));
    return int'(line[(key_row(key)%ROWS_LINE)*8+:8]);
  endfunction

  // Model updates

  function automatic void mark_unresolved(tb_row row, longint key);
    if (!row.unresolved) begin
      row.unresolved = 1'b1;
      bank_bound[key_bank(key)]++;
    end
  endfunction

  function automatic void model_op(int rank, rcc_op_t value, bit careful);
    longint key;
    tb_row  row;
    key = row_key(rank, int'(value.bank), int'(value.row));
    if (value.epoch_bit != cur_epoch[0]) begin
      ops_dropped++;
      // An INC of the previous epoch still counts in it: the entry of that
      // epoch takes it, or the row is reported due there. An INIT of it makes
      // no row due and is resolved without an event.
      if (value.op == RCC_INC && prev_valid) begin
        if (!prev_rows.exists(key)) prev_rows[key] = new_row(cycle);
        push_step(prev_rows[key], H_INC, 0, 1'b1, last_true(prev_rows[key]) + 1, cycle);
        if (!late_inc.exists(key)) late_inc[key] = cycle;
        late_incs++;
      end
      return;
    end
    ops_accepted++;
    if (value.op == RCC_INIT) begin
      longint first;
      first = (key >> GROUP_W) << GROUP_W;
      for (int i = 0; i < GROUP_ROWS; i++) begin
        longint member;
        bit own;
        int kept[$];
        member = first + i;
        own = member == key;
        // A row with a count of this epoch may be cached or in flight, and
        // then keeps it through a second INIT
        if (rows.exists(member)) kept = rows[member].steps[rows[member].steps.size()-1].vals;
        else rows[member] = new_row(cycle);
        push_step(rows[member], H_INIT, int'(value.init_value), own, (own && !careful) ? 1 : 0,
                  cycle);
        if (kept.size() > 0) begin
          tb_step step;
          step = rows[member].steps[rows[member].steps.size()-1];
          if (own) begin
            // The event reports v while the entry may keep its count
            push_step(rows[member], H_LOSS, 0, 1'b0, step.true_count, cycle);
            step = rows[member].steps[rows[member].steps.size()-1];
          end
          foreach (kept[j]) begin
            add_unique(step.extra, kept[j]);
            add_unique(step.vals, kept[j]);
          end
        end
      end
      mark_unresolved(rows[key], key);
    end else begin
      incs_accepted++;
      if (!rows.exists(key) && cold_ok) begin
        // No line of this epoch holds the row, so its count comes from the RCT
        rows[key] = new_row(cycle);
        rows[key].steps[0].vals.push_back(mem_count(key));
      end
      if (!rows.exists(key)) begin
        fail($sformatf("testbench sent RCC_INC to row %h outside a hot group", key));
        return;
      end
      row = rows[key];
      push_step(row, H_INC, 0, 1'b1, last_true(row) + 1, cycle);
      if (is_careful(key)) careful_restart(row, row.steps.size() - 2);
      mark_unresolved(row, key);
    end
  endfunction

  function automatic void model_dec(dec_t value, longint taken);
    longint key;
    tb_row  row;
    key = row_key(int'(value.bank) / BANKS_PER_RANK, int'(value.bank) % BANKS_PER_RANK,
                  int'(value.row));
    decs_accepted++;
    if (int'(value.epoch) != cur_epoch) return;
    decs_current++;
    if (!rows.exists(key)) begin
      fail($sformatf("testbench sent a decrement to row %h with no count", key));
      return;
    end
    row = rows[key];
    push_step(row, H_DEC, int'(value.amount), 1'b1, sat_sub(last_true(row), int'(value.amount)),
              taken);
    add_merged_dec(row);
    if (is_careful(key)) careful_restart(row, row.steps.size() - 2);
  endfunction

  // How a base meets the operations merged since it was taken. A fill takes
  // the decrement sum off before it adds the increments. A fill whose base
  // came from a failed read adds only the increments, because t_h - 1 already
  // stands for the lost count. A cached entry applies them one by one.
  typedef enum int {
    MERGE_FILL,
    MERGE_FAILED_READ,
    MERGE_IN_ORDER
  } merge_e;

  function automatic int in_order(tb_row row, int base, int from);
    int value;
    value = base;
    for (int k = from + 1; k < row.steps.size(); k++) begin
      if (row.steps[k].kind == H_INC) value = sat_add(value, 1);
      else if (row.steps[k].kind == H_DEC) value = sat_sub(value, row.steps[k].amount);
    end
    return value;
  endfunction

  // The miss may have started after any step from `from` up to `upto`, so
  // each such step is a possible base
  function automatic void merged_values(tb_row row, int base_vals[$], int from, int upto,
                                        merge_e mode, ref int out[$]);
    int incs;
    int decs;
    incs = 0;
    decs = 0;
    for (int k = row.steps.size() - 1; k >= from; k--) begin
      int bases[$];
      if (k < row.steps.size() - 1) begin
        if (row.steps[k+1].kind == H_INC) incs++;
        else if (row.steps[k+1].kind == H_DEC) decs = sat_add(decs, row.steps[k+1].amount);
        else if (row.steps[k+1].kind != H_LOSS) break;
      end
      if (k > upto) continue;
      bases = (base_vals.size() > 0) ? base_vals : row.steps[k].vals;
      foreach (bases[i]) begin
        case (mode)
          MERGE_FAILED_READ: add_unique(out, sat_add(bases[i], incs));
          MERGE_IN_ORDER: add_unique(out, in_order(row, bases[i], k));
          default: add_unique(out, sat_add(sat_sub(bases[i], decs), incs));
        endcase
      end
    end
  endfunction

  // A decrement merged into a waiting entry, whose read may also have failed
  function automatic void add_merged_dec(tb_row row);
    tb_step step;
    int none[$];
    int first;
    int last;
    step  = row.steps[row.steps.size()-1];
    first = row.pos.min() [0];
    last  = row.steps.size() - 1;
    merged_values(row, none, first, last, MERGE_FILL, step.extra);
    for (int l = first + 1; l < last; l++) begin
      if (row.steps[l].kind == H_LOSS && row.steps[l].failed_read) begin
        int one[$];
        one.push_back(row.steps[l].amount);
        merged_values(row, one, first, l - 1, MERGE_FAILED_READ, step.extra);
      end
    end
    foreach (step.extra[i]) add_unique(step.vals, step.extra[i]);
  endfunction

  function automatic bit is_careful(longint key);
    return careful_set[key_rank(key)].exists(set_of(key_rbank(key), key_row(key)));
  endfunction

  // A row of a careful set that misses restarts from t_h - 1: the increment
  // that misses adds one to it, a decrement leaves it, and the operations
  // after it apply in order. The miss may be at any operation after `from`.
  // A count at or above t_h is due anyway, so the true count is capped at
  // the restart value.
  function automatic void careful_restart(tb_row row, int from);
    tb_step last;
    int lost;
    lost = int'(thr.t_h) - 1;
    last = row.steps[row.steps.size()-1];
    for (int k = from + 1; k < row.steps.size(); k++) begin
      int value;
      if (!(row.steps[k].kind inside {H_INC, H_DEC})) continue;
      value = in_order(row, (row.steps[k].kind == H_INC) ? sat_add(lost, 1) : lost, k);
      add_unique(last.extra, value);
      add_unique(last.vals, value);
      if (value < last.true_count) last.true_count = value;
    end
  endfunction

  // A row whose count was lost: it may keep its count (cached) or restart from
  // a replacement value, with the operations merged since any step after its
  // last event applied on top
  function automatic void model_row_loss(tb_row row, int values[$], merge_e mode);
    tb_step step;
    tb_step last;
    int floor;
    last = row.steps[row.steps.size()-1];
    step = new();
    step.kind = H_LOSS;
    step.cycle = cycle;
    step.failed_read = mode == MERGE_FAILED_READ;
    step.merge_mode = int'(mode);
    step.amount = values[0];
    floor = COUNT_MAX;
    foreach (values[v]) begin
      int one[$];
      one.push_back(values[v]);
      merged_values(row, one, row.pos.min() [0], row.steps.size() - 1, mode, step.extra);
      // A parity error may also hit an entry that still had a fill to come
      if (mode == MERGE_IN_ORDER)
        merged_values(row, one, row.pos.min() [0], row.steps.size() - 1, MERGE_FILL, step.extra);
      if (values[v] < floor) floor = values[v];
    end
    step.true_count = (last_true(row) < floor) ? last_true(row) : floor;
    step_apply(step, last.vals);
    // A loss right after another one that allows no value the last step does
    // not already allow adds nothing, so it is left out. This keeps a row's
    // history from growing with each parity error of the cache while nothing
    // happens to the row. An event may have narrowed the last loss to the
    // count it reported, and then a new loss of t_h - 1 is kept.
    if (last.kind == H_LOSS && last.merge_mode == int'(mode) &&
        last.true_count == step.true_count) begin
      bit adds;
      adds = 1'b0;
      foreach (step.vals[i]) if (!in_list(last.vals, step.vals[i])) adds = 1'b1;
      if (!adds) return;
    end
    row.steps.push_back(step);
  endfunction

  function automatic void model_line_loss(longint first, int values[$], merge_e mode);
    for (int i = 0; i < ROWS_LINE; i++) begin
      if (rows.exists(first + i)) model_row_loss(rows[first+i], values, mode);
    end
  endfunction

  // Decrements by id from their generation until an event acknowledges them.
  // An id is taken again only once its decrement is acknowledged or of an
  // earlier epoch, whose decrement the cache drops, as the queue does.
  dec_t ack_open[int];

  function automatic int free_dec_id();
    for (int id = 0; id < int'(JOB_SLOTS); id++) begin
      if (!ack_open.exists(id) || int'(ack_open[id].epoch) != cur_epoch) return id;
    end
    return -1;
  endfunction

  function automatic void check_acks(cnt_evt_t value);
    if (value.ack_only) fail("acknowledgement alone from the RCC");
    for (int id = 0; id < int'(ALL_JOB_SLOTS); id++) begin
      if (value.ack[id]) begin
        if (!ack_open.exists(id) || ack_open[id].bank != value.bank ||
            ack_open[id].row != value.row || ack_open[id].epoch != value.epoch) begin
          fail($sformatf("event of row %0d epoch %0d acknowledges decrement %0d, not open for it",
                         value.row, value.epoch, id));
        end else begin
          ack_open.delete(id);
        end
      end
    end
  endfunction

  function automatic void model_event(int rank, cnt_evt_t value);
    longint key;
    tb_row row;
    string text;
    bank_addr_t bank;
    bank = bank_addr_t'(value.bank);
    events_accepted++;
    check_acks(value);
    if (int'(bank.rank) != rank) begin
      fail($sformatf("count event of rank %0d on the stream of rank %0d", bank.rank, rank));
      return;
    end
    if (value.table_row) fail("count event from the RCC with table_row set");
    key = row_key(rank, int'({bank.bg, bank.ba}), int'(value.row));
    if (int'(value.epoch) == cur_epoch && rows.exists(key)) begin
      row = rows[key];
      if (row.unresolved) begin
        row.unresolved = 1'b0;
        bank_bound[key_bank(key)]--;
      end
      dispatch[key] = int'(value.count);
    end else if (prev_valid && int'(value.epoch) == prev_epoch && prev_rows.exists(key)) begin
      row = prev_rows[key];
      if (late_inc.exists(key) && cycle >= late_inc[key] + 3) late_inc.delete(key);
      // A late increment, or a miss entry with increments dropped at the
      // boundary, reports its row due: t_h of that epoch, an over-estimate
      if (int'(value.count) == prev_t_h) begin
        late_events++;
        return;
      end
    end else begin
      fail($sformatf(
           "count event rank %0d bank %0d row %0d count %0d epoch %0d: no operation on that row in that epoch (now %0d)",
           rank,
           {
             bank.bg, bank.ba
           },
           value.row,
           value.count,
           value.epoch,
           cur_epoch
           ));
      return;
    end
    text = match_event(row, int'(value.count), cycle, 3);
    last_event_cycle[key] = cycle;
    if (text != "") begin
      fail($sformatf(
           "count event rank %0d bank %0d row %0d epoch %0d: %s",
           rank,
           {
             bank.bg, bank.ba
           },
           value.row,
           value.epoch,
           text
           ));
    end
  endfunction

  function automatic void model_flip();
    if (late_inc.size() != 0) fail($sformatf("%0d late increments of the epoch before the last boundary never reported", late_inc.size()));
    late_inc.delete();
    prev_t_h = int'(thr.t_h);
    prev_rows = rows;
    prev_dispatch = dispatch;
    rows.delete();
    dispatch.delete();
    hot.delete();
    prev_epoch = cur_epoch;
    prev_valid = 1'b1;
    cur_epoch  = int'(epoch_info.epoch);
    foreach (careful_set[r]) careful_set[r].delete();
    foreach (bank_bound[b]) bank_bound[b] = 0;
    foreach (bound_hist[i]) bound_hist[i] = bank_bound;
  endfunction

  function automatic void model_reset();
    rows.delete();
    prev_rows.delete();
    dispatch.delete();
    prev_dispatch.delete();
    hot.delete();
    prev_valid = 1'b0;
    late_inc.delete();
    foreach (careful_set[r]) careful_set[r].delete();
    foreach (bank_bound[b]) bank_bound[b] = 0;
    foreach (bound_hist[i]) bound_hist[i] = bank_bound;
    foreach (op_queue[r]) begin
      op_queue[r].delete();
      careful_queue[r].delete();
    end
    dec_queue.delete();
    dec_flight.delete();
    ack_open.delete();
  endfunction

  // Stand-in GCT: INIT on the first ACT of a cold group, then INC

  function automatic void push_op(int rank, rcc_op_e kind, longint key, int init, bit careful);
    rcc_op_t value;
    value.op = kind;
    value.bank = rbank_t'(key_rbank(key));
    value.row = row_t'(key_row(key));
    value.init_value = count_t'(init);
    value.epoch_bit = cur_epoch[0];
    op_queue[rank].push_back(value);
    careful_queue[rank].push_back(careful);
  endfunction

  function automatic void gen_act(longint key);
    int rank;
    rank = key_rank(key);
    if (!hot.exists(group_key(key))) begin
      hot[group_key(key)] = 1'b1;
      if (chance(careful_pct)) begin
        push_op(rank, RCC_INIT, key, int'(thr.t_h) - 1, 1'b1);
        push_op(rank, RCC_INC, key, 0, 1'b0);
      end else begin
        push_op(rank, RCC_INIT, key, int'(thr.t_g), 1'b0);
      end
    end else begin
      push_op(rank, RCC_INC, key, 0, 1'b0);
    end
  endfunction

  function automatic void generate_ops();
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint key;
      if (!gen_on || pool[r].size() == 0 || op_queue[r].size() >= queue_max) continue;
      key = pool[r][$urandom_range(pool[r].size()-1)];
      gen_act(key);
      // A burst over rows of one line shares its read
      if (chance(burst_pct)) begin
        int count;
        count = $urandom_range(6, 2);
        for (int i = 0; i < count; i++) begin
          gen_act(((key / ROWS_LINE) * ROWS_LINE) + $urandom_range(ROWS_LINE - 1));
        end
      end
    end
  endfunction

  function automatic void generate_decs();
    longint keys  [$];
    longint key;
    dec_t   value;
    if (!gen_on || dec_queue.size() >= 2 || free_dec_id() < 0) return;
    if (prev_valid && prev_dispatch.size() > 0 && chance(dec_old_pct)) begin
      foreach (prev_dispatch[k]) keys.push_back(k);
      key = keys[$urandom_range(keys.size()-1)];
      value.amount = count_t'(prev_dispatch[key]);
      value.epoch = epoch_t'(prev_epoch);
      prev_dispatch.delete(key);
    end else if (dispatch.size() > 0 && chance(dec_pct)) begin
      foreach (dispatch[k]) keys.push_back(k);
      key = keys[$urandom_range(keys.size()-1)];
      value.amount = count_t'(dispatch[key]);
      if (chance(dec_odd_pct)) value.amount = count_t'($urandom_range(COUNT_MAX));
      value.epoch = epoch_t'(cur_epoch);
      dispatch.delete(key);
    end else begin
      return;
    end
    value.bank = bank_t'(key_bank(key));
    value.row  = row_t'(key_row(key));
    value.id   = job_id_t'(free_dec_id());
    ack_open[int'(value.id)] = value;
    dec_queue.push_back(value);
  endfunction

  // Responder: stores RCT lines and answers in random order; requests to one
  // line are performed in their arrival order

  function automatic int latency(bit write);
    return write ? $urandom_range(wr_lat_max, wr_lat_min) : $urandom_range(rd_lat_max, rd_lat_min);
  endfunction

  function automatic void accept_request(meta_creq_t value);
    tb_req  req;
    longint first;
    foreach (outstanding[i]) begin
      if (outstanding[i].req.ctag == value.ctag) begin
        fail($sformatf("client tag %0d reused while outstanding", value.ctag));
      end
    end
    if (rsp_req != null && rsp_req.req.ctag == value.ctag) begin
      fail($sformatf("client tag %0d reused before its response was taken", value.ctag));
    end
    first = line_first_row(value.addr);
    if (first < 0) fail($sformatf("request to line %h outside the RCT", value.addr));
    if (value.burst != BURST_NONE) fail("RCT request with a burst marker");
    if (value.poison) fail("RCT request with poison set");
    if (value.op == META_RD && (value.data != '0 || value.mask != '0))
      fail("RCT read with data or mask set");
    if (value.op == META_WR) begin
      if (value.mask == '0) fail("RCT write with an empty mask");
      for (int b = 1; b < LINE_BYTES; b++) begin
        if (value.data[b*8+:8] != value.data[7:0]) begin
          fail($sformatf("RCT write to %h without the same value in every byte", value.addr));
          break;
        end
      end
      foreach (outstanding[i]) begin
        if (outstanding[i].key == longint'(value.addr) && outstanding[i].req.op == META_WR) begin
          fail($sformatf("two writes to line %h outstanding", value.addr));
        end
      end
      if (rsp_req != null && rsp_req.key == longint'(value.addr) && rsp_req.req.op == META_WR &&
          !(mrsp_valid && mrsp_ready)) begin
        fail($sformatf("two writes to line %h outstanding", value.addr));
      end
    end
    if (int'(value.ctag) >> (ctag_idx_w + RANK_W) != int'(value.op == META_WR) ||
        ((int'(value.ctag) >> ctag_idx_w) & ((1 << RANK_W) - 1)) != int'(value.addr.rank)) begin
      fail($sformatf(
           "client tag %0d does not hold rank %0d and write bit %0d",
           value.ctag,
           value.addr.rank,
           value.op == META_WR
           ));
    end
    if ((int'(value.ctag) & ((1 << ctag_idx_w) - 1)) >=
        ((value.op == META_WR) ? SLOTS_PER_RANK : MISS_PER_RANK)) begin
      fail($sformatf("client tag %0d names no %s", value.ctag,
                     (value.op == META_WR) ? "write slot" : "miss entry"));
    end
    req = new();
    req.req = value;
    req.key = longint'(value.addr);
    req.due = cycle + latency(value.op == META_WR);
    req.seq = req_seq++;
    req.at = cycle;
    req.epoch = cur_epoch;
    outstanding.push_back(req);
    if (value.op == META_WR) begin
      writes++;
      write_log.push_back(req);
    end else begin
      reads++;
      reads_of_line[req.key] = reads_of_line.exists(req.key) ? reads_of_line[req.key] + 1 : 1;
    end
  endfunction

  function automatic bit eligible(int index);
    tb_req req;
    req = outstanding[index];
    if (req.due > cycle) return 1'b0;
    if (req.req.op == META_WR && (hold_all_writes || (hold_write.exists(
            req.key
        ) && hold_write[req.key] > cycle))) begin
      return 1'b0;
    end
    if (req.req.op == META_RD && hold_read.exists(req.key)) return 1'b0;
    foreach (outstanding[i]) begin
      if (outstanding[i].key == req.key && outstanding[i].seq < req.seq) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic crsp_status_e pick_status(tb_req req);
    bit write;
    write = req.req.op == META_WR;
    // Lines being repaired see no random errors until a multi-byte write
    // lands, so that a test decides how often a repair fails. A multi-byte
    // write to a line with a failure pending is its repair.
    if (write && fail_writes.exists(req.key) && $countones(req.req.mask) > 1) begin
      if (--fail_writes[req.key] == 0) fail_writes.delete(req.key);
      return CRSP_UNCORR;
    end
    if (repairing.exists(req.key)) begin
      if (write && $countones(req.req.mask) > 1) repairing.delete(req.key);
      return CRSP_OK;
    end
    if (write) begin
      if (force_wr.size() > 0) return force_wr.pop_front();
      if (err_classes.size() > 0 && chance(wr_err_pct))
        return err_classes[$urandom_range(err_classes.size()-1)];
    end else begin
      if (force_rd.size() > 0) return force_rd.pop_front();
      if (err_classes.size() > 0 && chance(rd_err_pct))
        return err_classes[$urandom_range(err_classes.size()-1)];
    end
    return chance(10) ? CRSP_CORRECTED : CRSP_OK;
  endfunction

  // Perform the chosen request against memory and build its response
  function automatic meta_crsp_t perform(tb_req req, output crsp_status_e status);
    meta_crsp_t value;
    logic [LINE_BITS-1:0] line;
    bit lands;
    status = pick_status(req);
    value.ctag = req.req.ctag;
    value.status = status;
    value.data = random_line();
    line = mem_line(req.key);
    if (req.req.op == META_WR) begin
      lands = (status inside {CRSP_OK, CRSP_CORRECTED}) || (status == CRSP_TIMEOUT && chance(50));
      if (lands) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (req.req.mask[b]) line[b*8+:8] = req.req.data[b*8+:8];
        end
        mem[req.key] = line;
      end
    end else if (status inside {CRSP_OK, CRSP_CORRECTED}) begin
      value.data = line;
    end
    return value;
  endfunction

  // The design sees the response: a failed access loses the line's counts
  function automatic void response_taken(tb_req req, crsp_status_e status);
    int values[$];
    longint first;
    if (status inside {CRSP_OK, CRSP_CORRECTED}) return;
    if (req.req.op == META_WR) wr_errors++;
    else rd_errors++;
    if (req.epoch != cur_epoch) return;
    first = line_first_row(req.req.addr);
    if (first < 0) return;
    // A failed write, a repair too, is repaired with max(t_h - 1, its value)
    if (req.req.op == META_WR && int'(req.req.data[7:0]) > int'(thr.t_h) - 1) begin
      values.push_back(int'(req.req.data[7:0]));
    end else begin
      values.push_back(int'(thr.t_h) - 1);
    end
    repairing[req.key] = 1'b1;
    model_line_loss(first, values, (req.req.op == META_RD) ? MERGE_FAILED_READ : MERGE_FILL);
  endfunction

  function automatic void watchdog_stop(string why);
    foreach (outstanding[i])
    $display(
        "outstanding ctag %0d %s addr %h due %0d seq %0d eligible %b",
        outstanding[i].req.ctag,
        outstanding[i].req.op.name(),
        outstanding[i].req.addr,
        outstanding[i].due,
        outstanding[i].seq,
        eligible(
            i
        )
    );
    $fatal(
        1,
        "watchdog: tb_rhm_rcc %s %s: op_valid %b op_ready %b queued %0d/%0d, dec_valid %b dec_ready %b, requests outstanding %0d, meta_req_valid %b, meta_rsp_valid %b ready %b, cnt_valid %b, unres %p",
        test_name, why, op_valid, op_ready, op_queue[0].size(), op_queue[NUM_RANKS-1].size(),
        dec_valid, dec_ready, outstanding.size(), mreq_valid, mrsp_valid, mrsp_ready, cnt_valid,
        unres);
  endfunction

  // Cycle loop: sample every handshake of the edge, update the model, then
  // drive the inputs of the next cycle

  always @(posedge clk) begin
    cycle++;
    // Watchdogs: a test that runs past its cycle budget, or whose ports make
    // no progress while work is left, ends with the state of every port
    if (rst_n && (op_valid & op_ready) == '0 && (cnt_valid & cnt_ready) == '0 &&
        !(dec_valid && dec_ready) && !(mreq_valid && mreq_ready) && !(mrsp_valid && mrsp_ready) &&
        busy()) begin
      stuck_cycles++;
    end else begin
      stuck_cycles = 0;
    end
    if (cycle > watchdog_limit) watchdog_stop($sformatf("still running at cycle %0d", cycle));
    if (stuck_cycles > STUCK_LIMIT)
      watchdog_stop($sformatf("no handshake on any port for %0d cycles with work left", stuck_cycles));

    if (!rst_n) begin
      if (!reset_reported && (op_ready !== '0 || dec_ready !== 1'b0 || cnt_valid !== '0 || mreq_valid !== 1'b0 ||
          mrsp_ready !== 1'b0)) begin
        reset_reported = 1'b1;
        fail($sformatf(
             "a ready or valid output is high in reset: op_ready %b dec_ready %b cnt_valid %b meta_req_valid %b meta_rsp_ready %b",
             op_ready,
             dec_ready,
             cnt_valid,
             mreq_valid,
             mrsp_ready
             ));
      end
      cnt_wait  <= '0;
      mreq_wait <= 1'b0;
    end else begin
      // Ready timing after reset, and the response register freed after use
      if (!rst_prev) begin
        reset_end = cycle;
        rsp_taken = cycle;
      end
      if (!reset_ready_reported && cycle - reset_end < RCC_SETS - 1 && (op_ready != '0 || dec_ready)) begin
        reset_ready_reported = 1'b1;
        fail($sformatf(
             "op_ready_o or dec_ready_o high %0d cycles after reset, before the sweep of %0d sets",
             cycle - reset_end,
             RCC_SETS
             ));
      end
      // A scrub pass ends within RCC_SCRUB_CYCLES of the cycle the cache sees
      // its boundary, or of the end of the sweep after reset
      if (!rst_prev) scrub_from = cycle + RCC_SETS;
      if (epoch_info.boundary && cycle + 1 > scrub_from) scrub_from = cycle + 1;
      if (scrub && cycle - scrub_from + 1 > scrub_longest) scrub_longest = int'(cycle - scrub_from + 1);
      if (!scrub_reported && scrub && cycle - scrub_from >= longint'(RCC_SCRUB_CYCLES)) begin
        scrub_reported = 1'b1;
        fail($sformatf("scrub pass still running %0d cycles after its boundary, bound %0d",
                       cycle - scrub_from, RCC_SCRUB_CYCLES));
      end
      if (!rsp_late_reported && !mrsp_ready && cycle - rsp_taken > MISS_PER_RANK + 3) begin
        rsp_late_reported = 1'b1;
        fail($sformatf(
             "meta_rsp_ready_o low for %0d cycles since the last response or reset",
             cycle - rsp_taken
             ));
      end
      if (mrsp_ready) rsp_taken = cycle;
      if (cycle == reset_end) rsp_ready_seen = 1'b0;
      if (mrsp_ready) rsp_ready_seen = 1'b1;
      if (!rsp_ready_reported && cycle - reset_end == 2 && !rsp_ready_seen) begin
        rsp_ready_reported = 1'b1;
        fail("meta_rsp_ready_o still low in the third cycle after reset");
      end

      // Output handshakes held
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cnt_wait[r] && (cnt_valid[r] !== 1'b1 || cnt[r] !== cnt_prev[r])) begin
          fail($sformatf("count event of rank %0d dropped or changed before ready", r));
        end
      end
      if (mreq_wait && (mreq_valid !== 1'b1 || mreq !== mreq_prev)) begin
        fail("metadata request dropped or changed before ready");
      end
      cnt_wait  <= cnt_valid & ~cnt_ready;
      cnt_prev  <= cnt;
      mreq_wait <= mreq_valid && !mreq_ready;
      mreq_prev <= mreq;
      if ($isunknown(
              op_ready
          ) || $isunknown(
              dec_ready
          ) || $isunknown(
              cnt_valid
          ) || $isunknown(
              mreq_valid
          ) || $isunknown(
              mrsp_ready
          ) || $isunknown(
              unres
          ) || $isunknown(
              err
          ) || $isunknown(
              stat
          ) || $isunknown(
              loss
          )) begin
        fail("unknown value on a control output");
      end

      // Reports
      if ((err & ~(err_vec_t'(1) << ERR_RCC_PARITY) & ~(err_vec_t'(1) << ERR_RCT_LINE)) != '0) begin
        fail($sformatf("err_o bit outside the RCC's: %b", err));
      end
      if ((stat & ~(stat_vec_t'(1) << STAT_RCC_HIT) & ~(stat_vec_t'(1) << STAT_RCC_MISS) &
           ~(stat_vec_t'(1) << STAT_RAM_CORRECTED) & ~(stat_vec_t'(1) << STAT_LOSS_LOCAL)) != '0) begin
        fail($sformatf("stat_o bit outside the RCC's: %b", stat));
      end
      if ((loss & ~(loss_vec_t'(1) << LOSS_RCC)) != '0)
        fail($sformatf("loss_o bit outside the RCC's: %b", loss));
      // LOSS_RCC only for a boundary that came before the scrub was done
      if (loss[LOSS_RCC]) begin
        if (loss_expected > 0) begin
          loss_expected--;
          scrub_losses++;
        end else begin
          fail("LOSS_RCC without a boundary before the end of the scrub");
        end
      end
      // An unreadable way word may have held any row of its set, in the set
      // of the operation in S2 of the rank that reports it. The set then
      // serves every miss from t_h - 1 until the boundary, also for the
      // operations already past S0.
      if (err[ERR_RCC_PARITY]) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (par_err[r]) careful_set[r][int'(par_set[r])] = 1'b1;
        end
        foreach (rows[k]) begin
          if (is_careful(k)) careful_restart(rows[k], rows[k].pos.min() [0]);
        end
      end
      // An uncorrectable way word is a local loss
      if (err[ERR_RCC_PARITY] && !stat[STAT_LOSS_LOCAL])
        fail("ERR_RCC_PARITY without STAT_LOSS_LOCAL");
      parity_pulses += int'(err[ERR_RCC_PARITY]);
      corrected_pulses += int'(stat[STAT_RAM_CORRECTED]);
      local_pulses += int'(stat[STAT_LOSS_LOCAL]);
      line_pulses += int'(err[ERR_RCT_LINE]);
      loss_pulses += int'(loss[LOSS_RCC]);
      hits += int'(stat[STAT_RCC_HIT]);
      misses += int'(stat[STAT_RCC_MISS]);

      // Unresolved ACTs never below the rows known to wait for an event
      for (int b = 0; b < NUM_BANKS; b++) begin
        automatic int bound;
        bound = (bound_hist[0][b] < bound_hist[1][b]) ? bound_hist[0][b] : bound_hist[1][b];
        if (int'(unres[b]) < bound) begin
          fail($sformatf(
               "unres_o[%0d] = %0d with %0d rows waiting for their count event", b, unres[b], bound
               ));
        end
        if (unres[b] == '1) fail($sformatf("unres_o[%0d] saturated", b));
      end

      if (epoch_info.boundary) model_flip();

      // Decrements reaching S2
      while (dec_flight.size() > 0 && dec_flight[0].taken + DEC_JUDGED_CYCLES <= cycle) begin
        model_dec(dec_flight[0].value, dec_flight[0].taken);
        void'(dec_flight.pop_front());
      end

      // Count events first: they cannot include operations taken at this edge
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cnt_valid[r] && cnt_ready[r]) model_event(r, cnt[r]);
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (measure && op_valid[r]) begin
          op_offer_cycles++;
          if (!op_ready[r]) op_stall_cycles++;
        end
        if (op_valid[r] && op_ready[r]) begin
          model_op(r, op[r], op_careful[r]);
          void'(op_queue[r].pop_front());
          void'(careful_queue[r].pop_front());
          next_op_cycle[r] = cycle + gap_min[r];
        end
      end
      if (dec_valid && dec_ready) begin
        dec_flight.push_back('{value: dec, taken: cycle});
        void'(dec_queue.pop_front());
      end
      if (trace_from >= 0 && cycle >= trace_from) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (op_valid[r] && op_ready[r]) $display("%0d op r%0d %p", cycle, r, op[r]);
          if (cnt_valid[r] && cnt_ready[r]) $display("%0d event r%0d %p", cycle, r, cnt[r]);
        end
        if (dec_valid && dec_ready) $display("%0d dec %p", cycle, dec);
        if (mrsp_valid)
          $display(
              "%0d rsp ctag %0d %s ready %b", cycle, mrsp.ctag, mrsp.status.name(), mrsp_ready
          );
        if (mreq_valid && mreq_ready)
          $display(
              "%0d req ctag %0d %s addr %h mask %h",
              cycle,
              mreq.ctag,
              mreq.op.name(),
              mreq.addr,
              mreq.mask
          );
      end
      if (mrsp_valid && mrsp_ready) begin
        if (!rsp_stray) begin
          response_taken(rsp_req, rsp_status);
          last_rsp_cycle  = cycle;
          last_rsp_status = rsp_status;
        end
        rsp_req   = null;
        rsp_stray = 1'b0;
      end
      if (mreq_valid && mreq_ready) accept_request(mreq);

      bound_hist[1] = bound_hist[0];
      bound_hist[0] = bank_bound;
    end

    rst_prev = rst_n;

    // Next inputs
    if (rst_n) begin
      automatic logic [NUM_RANKS-1:0] next_valid;
      generate_ops();
      generate_decs();
      for (int r = 0; r < NUM_RANKS; r++) begin
        next_valid[r] = op_valid[r] && !op_ready[r];
        if (!next_valid[r] && op_queue[r].size() > 0 && cycle + 1 >= next_op_cycle[r] && !chance(
                gap_pct
            )) begin
          next_valid[r] = 1'b1;
        end
        // A decrement and an operation of one row are never offered together
        if (next_valid[r] && !(op_valid[r] && !op_ready[r]) && dec_valid && !dec_ready &&
            dec.row == op_queue[r][0].row && int'(dec.bank) ==
            r * BANKS_PER_RANK + int'(op_queue[r][0].bank)) begin
          next_valid[r] = 1'b0;
        end
        op_valid[r] <= next_valid[r];
        if (next_valid[r]) begin
          op[r] <= op_queue[r][0];
          op_careful[r] <= careful_queue[r][0];
        end else begin
          op[r] <= rcc_op_t'($urandom());
        end
      end
      if (!(dec_valid && !dec_ready)) begin
        automatic bit offer;
        offer = dec_queue.size() > 0 && chance(60);
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (offer && next_valid[r] && op_queue[r][0].row == dec_queue[0].row &&
              r * BANKS_PER_RANK + int'(op_queue[r][0].bank) == int'(dec_queue[0].bank)) begin
            offer = 1'b0;
          end
        end
        dec_valid <= offer;
        dec <= offer ? dec_queue[0] : dec_t'($urandom());
      end

      // Count sink and request port backpressure, with occasional long stalls
      if (cnt_stall > 0) cnt_stall--;
      for (int r = 0; r < NUM_RANKS; r++) cnt_ready[r] <= cnt_stall == 0 && chance(cnt_ready_pct);
      if (mreq_stall > 0) mreq_stall--;
      mreq_ready <= mreq_stall == 0 && chance(mreq_ready_pct);

      // Response
      if (!(mrsp_valid && !mrsp_ready)) begin
        automatic int picks[$];
        foreach (outstanding[i]) if (eligible(i)) picks.push_back(i);
        if (picks.size() > 0 && (fast_rsp || chance(80))) begin
          automatic int index;
          automatic meta_crsp_t response;
          index   = picks[$urandom_range(picks.size()-1)];
          rsp_req = outstanding[index];
          outstanding.delete(index);
          response = perform(rsp_req, rsp_status);
          mrsp <= response;
          mrsp_valid <= 1'b1;
        end else if (stray_tags.size() > 0 || (CTAG_SPACE < (1 << META_CTAG_W) && chance(stray_pct))) begin
          // A response whose tag has no request outstanding is dropped. In
          // traffic the tag lies above the unit's own tags, because a free tag
          // can be issued while the stray response waits for ready, and then
          // it is a true answer.
          automatic meta_crsp_t response;
          automatic bit used;
          response.data = random_line();
          response.status = CRSP_OK;
          if (stray_tags.size() > 0) response.ctag = stray_tags.pop_front();
          else response.ctag = META_CTAG_W'($urandom_range((1 << META_CTAG_W) - 1, CTAG_SPACE));
          used = 1'b0;
          foreach (outstanding[i]) if (outstanding[i].req.ctag == response.ctag) used = 1'b1;
          rsp_stray = !used;
          mrsp_valid <= !used;
          mrsp <= response;
        end else begin
          mrsp_valid <= 1'b0;
          mrsp <= meta_crsp_t'({$urandom(), $urandom()});
        end
      end
    end
  end

  // Reset: outstanding requests complete at once (the metadata port waits for
  // the front end to go idle), and every count is forgotten

  task automatic apply_reset(int cycles, bit op_first);
    @(negedge clk);
    rst_n = 1'b0;
    op_valid = '0;
    dec_valid = 1'b0;
    mrsp_valid = 1'b0;
    cnt_ready = '0;
    mreq_ready = 1'b0;
    ram_inject = '0;
    foreach (outstanding[i]) begin
      crsp_status_e status;
      void'(perform(outstanding[i], status));
    end
    outstanding.delete();
    rsp_req = null;
    model_reset();
    epoch_info.epoch = '0;
    epoch_info.boundary = 1'b0;
    epoch_info.failsafe = 1'b1;
    cur_epoch = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    foreach (next_op_cycle[r]) next_op_cycle[r] = 0;
    // An operation in the first cycle after reset
    if (op_first) begin
      longint key;
      key = pool[0][$urandom_range(pool[0].size()-1)];
      gen_act(key);
      op_valid[0] = 1'b1;
      op[0] = op_queue[0][0];
      op_careful[0] = careful_queue[0][0];
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic flip_epoch(bit new_thresholds);
    @(negedge clk);
    epoch_info.epoch = epoch_info.epoch + 1;
    epoch_info.boundary = 1'b1;
    @(negedge clk);
    epoch_info.boundary = 1'b0;
    if (new_thresholds) set_thresholds($urandom_range(T_RH_MAX, T_RH_MIN), $urandom_range(240, 2));
  endtask

  function automatic void set_thresholds(int t_rh, int t_g);
    int t_h;
    thr.t_rh = T_RH_W'(t_rh);
    thr.slack = SLACK_W'(SLACK_DEFAULT);
    t_h = t_rh / 2 - SLACK_DEFAULT;
    thr.t_h = count_t'(t_h);
    thr.t_g = count_t'((t_g < t_h - 1) ? t_g : t_h - 1);
    thr.n_pro = count_t'(t_h / 2);
    thr.blast2 = 1'b1;
  endfunction

  function automatic bit busy();
    if (op_valid != '0 || dec_valid || mreq_valid || mrsp_valid || cnt_valid != '0) return 1'b1;
    foreach (op_queue[r]) if (op_queue[r].size() > 0) return 1'b1;
    return dec_queue.size() > 0 || outstanding.size() > 0;
  endfunction

  // Wait until nothing moves for QUIET_CYCLES with every ready high
  task automatic drain();
    int quiet;
    bit gen_was;
    int cnt_pct;
    int mreq_pct;
    int stray_was;
    gen_was = gen_on;
    cnt_pct = cnt_ready_pct;
    mreq_pct = mreq_ready_pct;
    stray_was = stray_pct;
    stray_pct = 0;
    gen_on = 1'b0;
    cnt_ready_pct = 100;
    mreq_ready_pct = 100;
    cnt_stall = 0;
    mreq_stall = 0;
    hold_write.delete();
    hold_read.delete();
    hold_all_writes = 1'b0;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(negedge clk);
      quiet = busy() ? 0 : quiet + 1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (unres[b] != '0) fail($sformatf("unres_o[%0d] = %0d while idle", b, unres[b]));
    end
    gen_on = gen_was;
    cnt_ready_pct = cnt_pct;
    mreq_ready_pct = mreq_pct;
    stray_pct = stray_was;
  endtask

  // Every row settled: its last event covers every operation and the RCT or
  // the cache holds its estimate. A row whose RCT byte differs must be cached,
  // so one more ACT to it must not read its line.
  task automatic final_checks(int max_probes);
    longint probes[$];
    string  text;
    gen_on = 1'b0;
    drain();
    foreach (ack_open[id]) begin
      if (int'(ack_open[id].epoch) == cur_epoch) begin
        fail($sformatf("decrement %0d of row %0d never acknowledged", id, ack_open[id].row));
      end
    end
    foreach (rows[k]) begin
      text = settled_check(rows[k]);
      if (text != "")
        fail($sformatf(
             "row rank %0d bank %0d row %0d: %s", key_rank(k), key_rbank(k), key_row(k), text));
      else if (final_value(rows[k]) >= 0 && mem_count(k) != final_value(rows[k]))
        probes.push_back(k);
    end
    probes.shuffle();
    foreach (probes[i]) begin
      longint key;
      longint line;
      longint prior;
      int stored;
      int expected;
      if (i >= max_probes) break;
      key = probes[i];
      stored = mem_count(key);
      expected = final_value(rows[key]);
      // An earlier probe may have evicted and written back this row
      if (stored == expected) continue;
      line  = longint'(rct_line(key_rank(key), key_rbank(key), key_row(key)));
      prior = reads_of_line.exists(line) ? reads_of_line[line] : 0;
      @(negedge clk);
      gen_act(key);
      drain();
      if (reads_of_line.exists(line) && reads_of_line[line] != prior) begin
        fail($sformatf(
             "row rank %0d bank %0d row %0d: RCT holds %0d, model %0d, and the row was not cached",
             key_rank(
                 key
             ),
             key_rbank(
                 key
             ),
             key_row(
                 key
             ),
             stored,
             expected
             ));
      end
    end
    foreach (rows[k]) begin
      text = settled_check(rows[k]);
      if (text != "")
        fail($sformatf(
             "row rank %0d bank %0d row %0d: %s", key_rank(k), key_rbank(k), key_row(k), text));
    end
    if (rd_errors + wr_errors == 0 && line_pulses != 0)
      fail("ERR_RCT_LINE without a failed access");
    if (rd_errors + wr_errors > 0 && line_pulses == 0)
      fail("no ERR_RCT_LINE after failed accesses");
    if (ram_inject_used == 0 && parity_pulses != 0) fail("ERR_RCC_PARITY without injection");
    if (single_inject_used == 0 && corrected_pulses != 0)
      fail("STAT_RAM_CORRECTED without injection");
    // Each injection damages at most the next word written in each way of
    // each rank, and a corrected word is written back, so it is counted once
    if (corrected_pulses > single_inject_used * RCC_WAYS * NUM_RANKS)
      fail($sformatf("%0d STAT_RAM_CORRECTED pulses after %0d single-bit injections",
                     corrected_pulses, single_inject_used));
    // Failed writes of this epoch and unreadable way words are the local
    // losses; the two ranks share the pulse
    if (local_pulses > parity_pulses + wr_errors)
      fail($sformatf("%0d STAT_LOSS_LOCAL pulses for %0d uncorrectable words and %0d failed writes",
                     local_pulses, parity_pulses, wr_errors));
    if (parity_pulses + wr_errors == 0 && local_pulses != 0)
      fail("STAT_LOSS_LOCAL without an uncorrectable word or a failed write");
    if (ram_inject_used > 0 && parity_pulses == 0)
      fail($sformatf("no ERR_RCC_PARITY after %0d injections", ram_inject_used));
    if (loss_pulses != scrub_losses)
      fail("LOSS_RCC outside a boundary before the end of the scrub");
    if (loss_expected != 0)
      fail($sformatf("%0d boundaries before the end of the scrub without LOSS_RCC", loss_expected));
    if (late_inc.size() != 0)
      fail($sformatf("%0d late increments of the previous epoch never reported", late_inc.size()));
    $display(
        "tb_rhm_rcc %s seed %0d: %0d ops (%0d of an old epoch, %0d late INC, %0d late due reports), %0d INC, %0d decrements, %0d events, %0d reads, %0d writes, %0d/%0d failed reads/writes, %0d hits, %0d misses, %0d line errors, %0d parity errors, %0d corrected, %0d local losses, %0d losses, %0d probes, longest scrub pass %0d cycles",
        test_name, seed, ops_accepted, ops_dropped, late_incs, late_events, incs_accepted, decs_accepted, events_accepted,
        reads, writes, rd_errors, wr_errors, hits, misses, line_pulses, parity_pulses, corrected_pulses,
        local_pulses, loss_pulses,
        (probes.size() < max_probes) ? probes.size() : max_probes, scrub_longest);
  endtask

  // Pools

  function automatic int random_group_row(int rank, int rbank);
    int row;
    do row = $urandom_range(ROWS_PER_BANK - 1); while (table_row(row));
    return row;
  endfunction

  // Rows of random groups in every bank
  function automatic void pool_random(int groups, int rows_per_group);
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < groups; g++) begin
        int rbank;
        int base;
        rbank = $urandom_range(BANKS_PER_RANK - 1);
        base  = (random_group_row(r, rbank) / GROUP_ROWS) * GROUP_ROWS;
        for (int i = 0; i < rows_per_group; i++) begin
          pool[r].push_back(row_key(r, rbank, base + $urandom_range(GROUP_ROWS - 1)));
        end
      end
    end
  endfunction

  // Rows of random groups that the pool did not hold
  function automatic void pool_fresh(int groups, int rows_per_group);
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint old[$];
      old = pool[r];
      pool[r].delete();
      while (pool[r].size() < groups * rows_per_group) begin
        int rbank;
        int base;
        longint first;
        rbank = $urandom_range(BANKS_PER_RANK - 1);
        base  = (random_group_row(r, rbank) / GROUP_ROWS) * GROUP_ROWS;
        first = row_key(r, rbank, base);
        if (old.find_first_index(k) with (group_key(k) == group_key(first)).size() > 0) continue;
        if (pool[r].find_first_index(k) with (group_key(k) == group_key(first)).size() > 0) continue;
        for (int i = 0; i < rows_per_group; i++) pool[r].push_back(first + $urandom_range(GROUP_ROWS - 1));
      end
    end
  endfunction

  // Rows of many groups that fall in a few sets
  function automatic void pool_sets(int sets, int count);
    for (int r = 0; r < NUM_RANKS; r++) begin
      int targets[$];
      for (int s = 0; s < sets; s++) targets.push_back($urandom_range(RCC_SETS - 1));
      while (pool[r].size() < count) begin
        int row;
        int rbank;
        rbank = $urandom_range(BANKS_PER_RANK - 1);
        row   = random_group_row(r, rbank);
        if (in_list(targets, set_of(rbank, row))) pool[r].push_back(row_key(r, rbank, row));
      end
    end
  endfunction

  function automatic void defaults();
    gen_on = 1'b0;
    foreach (gap_min[r]) gap_min[r] = 2;
    gap_pct = 30;
    queue_max = 4;
    careful_pct = 10;
    burst_pct = 5;
    dec_pct = 10;
    dec_old_pct = 0;
    dec_odd_pct = 5;
    cnt_ready_pct = 85;
    mreq_ready_pct = 80;
    rd_lat_min = 4;
    rd_lat_max = 60;
    wr_lat_min = 4;
    wr_lat_max = 60;
    rd_err_pct = 0;
    wr_err_pct = 0;
    err_classes.delete();
    force_rd.delete();
    force_wr.delete();
    hold_all_writes = 1'b0;
    cnt_stall = 0;
    mreq_stall = 0;
    measure = 1'b0;
    stray_pct = 0;
    fast_rsp = 1'b0;
  endfunction

  // Directed helpers

  function automatic void act(longint key);
    gen_act(key);
  endfunction

  task automatic wait_ops();
    while (op_valid != '0 || op_queue[0].size() > 0 || op_queue[1%NUM_RANKS].size() > 0) begin
      @(negedge clk);
    end
  endtask

  // Tests

  task automatic test_random_mix();
    pool_random(24, 8);
    gen_on = 1'b1;
    run(30000);
  endtask

  task automatic test_set_pressure();
    pool_sets(2, 48);
    burst_pct = 0;
    gen_on = 1'b1;
    run(30000);
  endtask

  task automatic test_shared_line();
    pool_random(24, 16);
    burst_pct = 60;
    rd_lat_min = 20;
    rd_lat_max = 120;
    gen_on = 1'b1;
    run(30000);
  endtask

  // Groups become hot while their initializing writes are slow
  task automatic test_init_window();
    pool_random(64, 4);
    wr_lat_min = 100;
    wr_lat_max = 400;
    careful_pct = 20;
    burst_pct = 30;
    gen_on = 1'b1;
    for (int i = 0; i < 4; i++) begin
      run(8000);
      drain();
      if (i < 3) flip_epoch(1'b0);
    end
  endtask

  // Directed helpers for the model's cases

  function automatic longint line_of_key(longint key);
    return line_key_of(key);
  endfunction

  // A row of rank 0 bank `rbank` in set `set`, outside the groups listed
  function automatic int row_in_set(int rbank, int set, ref int avoid_groups[$]);
    int row;
    do
    row = random_group_row(0, rbank);
    while (set_of(
        rbank, row
    ) != set || in_list(
        avoid_groups, row / GROUP_ROWS
    ));
    avoid_groups.push_back(row / GROUP_ROWS);
    return row;
  endfunction

  task automatic settle(longint key);
    act(key);
    wait_ops();
  endtask

  task automatic expect_last_count(longint key, int value, string what);
    if (!rows.exists(key) || !rows[key].has_event || rows[key].last_count != value) begin
      fail($sformatf(
           "%s: last event of row %0d is %0d, expected %0d",
           what,
           key_row(
               key
           ),
           rows.exists(
               key
           ) ? rows[key].last_count : -1,
           value
           ));
    end
  endtask

  // Fill the set of `set` in rank 0 bank `rbank` with dirty rows of this
  // epoch, and make `count` more rows of the set hot but not cached
  task automatic fill_set(int rbank, int set, int count, ref int groups[$], ref int spare[$]);
    int full[$];
    for (int i = 0; i < count; i++) spare.push_back(row_in_set(rbank, set, groups));
    for (int i = 0; i < RCC_WAYS; i++) full.push_back(row_in_set(rbank, set, groups));
    foreach (spare[i]) begin
      act(row_key(0, rbank, spare[i]));
      act(row_key(0, rbank, spare[i]));
    end
    wait_ops();
    drain();
    foreach (full[i]) begin
      act(row_key(0, rbank, full[i]));
      act(row_key(0, rbank, full[i]));
    end
    wait_ops();
    drain();
  endtask

  // rcc_wb_behind_init: Y served from the initializing write, evicted while
  // that write is held, then missed again, must count on from its write-back
  task automatic test_wb_behind_init();
    int groups[$];
    int spare[$];
    int y;
    longint ykey;
    longint yline;
    longint reads_before;
    careful_pct = 0;
    for (int round = 0; round < 3; round++) begin
      groups.delete();
      spare.delete();
      y = random_group_row(0, 0);
      ykey = row_key(0, 0, y);
      groups.push_back(y / GROUP_ROWS);
      fill_set(0, set_of(0, y), RCC_WAYS, groups, spare);
      yline = line_of_key(ykey);
      hold_write[yline] = cycle + 1000000;
      hold_read[yline] = 1'b1;
      settle(ykey);
      for (int i = 0; i < 3; i++) begin
        settle(ykey);
        run(10);
      end
      foreach (spare[i]) settle(row_key(0, 0, spare[i]));
      run(300);
      reads_before = reads_of_line.exists(yline) ? reads_of_line[yline] : 0;
      settle(ykey);
      run(100);
      hold_write.delete(yline);
      hold_read.delete(yline);
      drain();
      expect_last_count(ykey, int'(thr.t_g) + 4, "rcc_wb_behind_init");
      if (!reads_of_line.exists(yline) || reads_of_line[yline] == reads_before) begin
        fail("rcc_wb_behind_init: Y's last miss did not read its line");
      end
      flip_epoch(1'b0);
      run(100);
    end
  endtask

  // rcc_repair_holds_response: a failed read while every write slot waits
  task automatic test_repair_holds_response();
    int groups[$];
    int spare[$];
    int set;
    int r;
    int q;
    longint rkey;
    longint rline;
    int errs;
    int pulses;
    longint failed_at;
    careful_pct = 0;
    set = $urandom_range(RCC_SETS - 1);
    fill_set(1, set, SLOTS_PER_RANK, groups, spare);
    // R: untouched row of a settled hot group, in a line with no write-back
    do r = random_group_row(0, 1); while (in_list(groups, r / GROUP_ROWS));
    rkey = row_key(0, 1, r);
    rline = line_of_key(rkey);
    q = (r / GROUP_ROWS) * GROUP_ROWS + ((r % GROUP_ROWS) + ROWS_LINE) % GROUP_ROWS;
    settle(row_key(0, 1, q));
    drain();
    // R's read waits while the write-backs of the set take every slot
    hold_read[rline] = 1'b1;
    settle(rkey);
    run(20);
    hold_all_writes = 1'b1;
    foreach (spare[i]) act(row_key(0, 1, spare[i]));
    wait_ops();
    run(300);
    errs   = rd_errors;
    pulses = line_pulses;
    force_rd.push_back(CRSP_UNCORR);
    hold_read.delete(rline);
    while (rd_errors == errs) @(negedge clk);
    failed_at = cycle;
    // The response register must free itself while the slots stay full
    begin
      bit seen;
      seen = 1'b0;
      repeat (4) begin
        @(negedge clk);
        if (mrsp_ready) seen = 1'b1;
      end
      if (!seen)
        fail(
            "rcc_repair_holds_response: meta_rsp_ready_o still low 4 cycles after the failed read");
    end
    run(100);
    hold_all_writes = 1'b0;
    drain();
    expect_last_count(rkey, int'(thr.t_h), "rcc_repair_holds_response");
    if (line_pulses - pulses != 1)
      fail($sformatf("rcc_repair_holds_response: %0d ERR_RCT_LINE pulses", line_pulses - pulses));
    begin
      bit found;
      found = 1'b0;
      foreach (write_log[i]) begin
        if (write_log[i].key == rline && write_log[i].at >= failed_at && !found) begin
          found = 1'b1;
          if (write_log[i].req.mask != '1 || write_log[i].req.data[7:0] != count_t'(int'(thr.t_h) - 1)) begin
            fail($sformatf(
                 "rcc_repair_holds_response: repair of R's line has mask %h value %0d",
                 write_log[i].req.mask,
                 write_log[i].req.data[7:0]
                 ));
          end
        end
      end
      if (!found) fail("rcc_repair_holds_response: no repair write of R's line");
    end
  endtask

  // rcc_owner_gone_at_boundary: the failed read's owner is dropped at a boundary
  task automatic test_owner_gone_at_boundary();
    int r;
    int n;
    longint rkey;
    longint rline;
    longint inc_at;
    longint rsp_at;
    int pulses;
    int losses;
    careful_pct = 0;
    for (int round = 0; round < 3; round++) begin
      r = random_group_row(0, 1);
      rkey = row_key(0, 1, r);
      settle(row_key(
             0, 1, (r / GROUP_ROWS) * GROUP_ROWS + ((r % GROUP_ROWS) + ROWS_LINE) % GROUP_ROWS));
      drain();
      rline = line_of_key(rkey);
      hold_read[rline] = 1'b1;
      pulses = line_pulses;
      losses = loss_pulses;
      inc_at = cycle;
      settle(rkey);
      run(20);
      flip_epoch(1'b0);
      run(5);
      force_rd.push_back(CRSP_POISONED);
      hold_read.delete(rline);
      while (force_rd.size() > 0) @(negedge clk);
      run(5);
      rsp_at = last_rsp_cycle;
      run(RCC_SETS + 20);
      do n = random_group_row(0, 1); while (n / GROUP_ROWS == r / GROUP_ROWS);
      settle(row_key(0, 1, n));
      settle(row_key(0, 1, n));
      drain();
      if (last_event_cycle.exists(rkey) && last_event_cycle[rkey] > inc_at) begin
        fail("rcc_owner_gone_at_boundary: count event for R after its dropped miss");
      end
      foreach (write_log[i]) begin
        if (write_log[i].key == rline && write_log[i].at >= rsp_at) begin
          fail(
              "rcc_owner_gone_at_boundary: write to R's line after the failed read of the old epoch");
        end
      end
      if (line_pulses - pulses != 1)
        fail($sformatf("rcc_owner_gone_at_boundary: %0d ERR_RCT_LINE pulses", line_pulses - pulses
             ));
      if (loss_pulses != losses) fail("rcc_owner_gone_at_boundary: LOSS_RCC pulsed");
    end
  endtask

  // rcc_share_after_response: the read of A answered around B's lookup
  task automatic test_share_after_response();
    careful_pct = 0;
    fast_rsp = 1'b1;
    for (int offset = -3; offset <= 4; offset++) begin
      int a;
      int b;
      longint akey;
      longint bkey;
      longint line;
      a = random_group_row(0, 1);
      akey = row_key(0, 1, a);
      b = (a / ROWS_LINE) * ROWS_LINE +
          ((a % ROWS_LINE) + 1 + $urandom_range(ROWS_LINE - 2)) % ROWS_LINE;
      bkey = row_key(0, 1, b);
      // Make the group hot through a row of its other line
      settle(row_key(
             0, 1, (a / GROUP_ROWS) * GROUP_ROWS + ((a % GROUP_ROWS) + ROWS_LINE) % GROUP_ROWS));
      drain();
      line = line_of_key(akey);
      hold_read[line] = 1'b1;
      settle(akey);
      while (!reads_of_line.exists(line)) @(negedge clk);
      run(5);
      if (offset < 0) begin
        hold_read.delete(line);
        run(-offset);
        settle(bkey);
      end else begin
        settle(bkey);
        run(offset);
        hold_read.delete(line);
      end
      drain();
      expect_last_count(bkey, int'(thr.t_g) + 1, $sformatf(
                        "rcc_share_after_response offset %0d", offset));
      reads_of_line.delete(line);
    end
  endtask

  // rcc_write_order_dropped: a queued write dropped at a boundary between
  // an outstanding one and a new one of its line
  task automatic test_write_order_dropped();
    int g;
    longint gkey;
    longint line0;
    logic [LINE_BITS-1:0] stored;
    careful_pct = 0;
    g = random_group_row(0, 2);
    g = (g / GROUP_ROWS) * GROUP_ROWS + ROWS_LINE + $urandom_range(ROWS_LINE - 1);
    gkey = row_key(0, 2, g);
    line0 = line_of_key(row_key(0, 2, (g / GROUP_ROWS) * GROUP_ROWS));
    hold_write[line0] = cycle + 1000000;
    set_thresholds(T_RH_DEFAULT, 100);
    settle(gkey);
    run(50);
    flip_epoch(1'b0);
    set_thresholds(T_RH_DEFAULT, 120);
    run(RCC_SETS + 20);
    settle(gkey);
    run(50);
    flip_epoch(1'b0);
    set_thresholds(T_RH_DEFAULT, 140);
    run(RCC_SETS + 20);
    settle(gkey);
    run(50);
    hold_write.delete(line0);
    drain();
    stored = mem_line(line0);
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (stored[i*8+:8] != 8'd140) begin
        fail($sformatf(
             "rcc_write_order_dropped: byte %0d of line 0 holds %0d after the release, expected 140",
             i,
             stored[i*8+:8]
             ));
        break;
      end
    end
  endtask

  // Directed helpers for the added cases

  function automatic void set_byte(longint key, int value);
    logic [LINE_BITS-1:0] line;
    line = mem_line(line_key_of(key));
    line[(key_row(key)%ROWS_LINE)*8+:8] = 8'(value);
    mem[line_key_of(key)] = line;
  endfunction

  task automatic send_dec(longint key, int amount);
    dec_t value;
    value.bank = bank_t'(key_bank(key));
    value.row = row_t'(key_row(key));
    value.amount = count_t'(amount);
    value.epoch = epoch_t'(cur_epoch);
    value.id = job_id_t'(free_dec_id());
    ack_open[int'(value.id)] = value;
    dec_queue.push_back(value);
    while (dec_queue.size() > 0) @(negedge clk);
  endtask

  task automatic wait_read(longint line, longint prior);
    while (!reads_of_line.exists(line) || reads_of_line[line] == prior) @(negedge clk);
  endtask

  function automatic longint reads_of(longint line);
    return reads_of_line.exists(line) ? reads_of_line[line] : 0;
  endfunction

  // A row of the same group in the group's other line
  function automatic int other_line_row(int row);
    return (row / GROUP_ROWS) * GROUP_ROWS + ((row % GROUP_ROWS) + ROWS_LINE) % GROUP_ROWS;
  endfunction

  // INC without an INIT in this epoch reads whatever the RCT holds, and an
  // entry left from two epochs back must not alias the row
  task automatic test_inc_without_init();
    longint keys[$];
    int groups[$];
    cold_ok = 1'b1;
    while (keys.size() < 12) begin
      int rank;
      int rbank;
      int row;
      rank  = keys.size() % NUM_RANKS;
      rbank = $urandom_range(BANKS_PER_RANK - 1);
      row   = random_group_row(rank, rbank);
      if (in_list(groups, int'(group_key(row_key(rank, rbank, row))))) continue;
      groups.push_back(int'(group_key(row_key(rank, rbank, row))));
      keys.push_back(row_key(rank, rbank, row));
    end
    foreach (keys[i]) if (i % 3 == 0) set_byte(keys[i], COUNT_MAX - $urandom_range(2));
    for (int round = 0; round < 4; round++) begin
      int stored[$];
      int count[$];
      foreach (keys[i]) begin
        stored.push_back(mem_count(keys[i]));
        count.push_back($urandom_range(3, 1));
        repeat (count[i]) push_op(key_rank(keys[i]), RCC_INC, keys[i], 0, 1'b0);
      end
      wait_ops();
      drain();
      foreach (keys[i]) begin
        expect_last_count(keys[i], sat_add(stored[i], count[i]), $sformatf(
                          "rcc_inc_without_init round %0d", round));
      end
      flip_epoch(1'b0);
      run(RCC_SETS + 50);
    end
  endtask

  // A second INIT of a hot group: cached rows keep their counts, the others
  // take the new value, and the op's own row reports it
  task automatic test_init_keeps_cached();
    careful_pct = 0;
    for (int round = 0; round < 4; round++) begin
      int rbank;
      int first;
      int a, b, c;
      int value;
      longint akey, bkey, ckey;
      rbank = $urandom_range(BANKS_PER_RANK - 1);
      first = (random_group_row(0, rbank) / GROUP_ROWS) * GROUP_ROWS;
      a = first + $urandom_range(GROUP_ROWS - 1);
      do b = first + $urandom_range(GROUP_ROWS - 1); while (b == a);
      do c = first + $urandom_range(GROUP_ROWS - 1); while (c == a || c == b);
      akey = row_key(0, rbank, a);
      bkey = row_key(0, rbank, b);
      ckey = row_key(0, rbank, c);
      repeat (4) settle(akey);
      repeat (2) settle(bkey);
      drain();
      expect_last_count(akey, int'(thr.t_g) + 3, "rcc_init_keeps_cached before");
      expect_last_count(bkey, int'(thr.t_g) + 2, "rcc_init_keeps_cached before");
      value = int'(thr.t_h) - 1 - round;
      push_op(0, RCC_INIT, akey, value, 1'b1);
      wait_ops();
      drain();
      expect_last_count(akey, value, "rcc_init_keeps_cached own row");
      settle(bkey);
      settle(ckey);
      drain();
      expect_last_count(bkey, int'(thr.t_g) + 3, "rcc_init_keeps_cached cached row");
      expect_last_count(ckey, value + 1, "rcc_init_keeps_cached uncached row");
      flip_epoch(1'b0);
      run(RCC_SETS + 50);
    end
  endtask

  // rcc_failed_read_merged_dec: a failed read under merged increments and a
  // decrement fills t_h - 1 plus the increments
  task automatic test_failed_read_merged_dec();
    crsp_status_e classes[4] = '{CRSP_UNCORR, CRSP_POISONED, CRSP_TIMEOUT, CRSP_REFUSED};
    careful_pct = 0;
    foreach (classes[round]) begin
      int r;
      int pulses;
      longint rkey;
      longint rline;
      longint reads_prior;
      r = random_group_row(0, 1);
      rkey = row_key(0, 1, r);
      rline = line_of_key(rkey);
      settle(row_key(0, 1, other_line_row(r)));
      drain();
      hold_read[rline] = 1'b1;
      reads_prior = reads_of(rline);
      settle(rkey);
      wait_read(rline, reads_prior);
      send_dec(rkey, $urandom_range(40, 1));
      settle(rkey);
      run(10);
      pulses = line_pulses;
      force_rd.push_back(classes[round]);
      hold_read.delete(rline);
      drain();
      expect_last_count(rkey, int'(thr.t_h) + 1, $sformatf(
                        "rcc_failed_read_merged_dec %s", classes[round].name()));
      if (line_pulses - pulses != 1)
        fail($sformatf("rcc_failed_read_merged_dec: %0d ERR_RCT_LINE pulses", line_pulses - pulses));
      reads_of_line.delete(rline);
      flip_epoch(1'b0);
      run(RCC_SETS + 50);
    end
  endtask

  // A miss on a line whose repair waits for a write slot is served from
  // t_h - 1 without a read
  task automatic test_repair_serves_miss();
    int groups[$];
    int spare[$];
    int set;
    int r, r2;
    longint rkey, r2key;
    longint rline;
    longint reads_prior;
    int errs;
    careful_pct = 0;
    set = $urandom_range(RCC_SETS - 1);
    fill_set(1, set, SLOTS_PER_RANK, groups, spare);
    do r = random_group_row(0, 1);
    while (in_list(groups, r / GROUP_ROWS) || set_of(1, r) == set);
    do r2 = (r / ROWS_LINE) * ROWS_LINE + $urandom_range(ROWS_LINE - 1);
    while (r2 == r || set_of(1, r2) == set);
    rkey  = row_key(0, 1, r);
    r2key = row_key(0, 1, r2);
    rline = line_of_key(rkey);
    settle(row_key(0, 1, other_line_row(r)));
    drain();
    hold_read[rline] = 1'b1;
    settle(rkey);
    run(20);
    hold_all_writes = 1'b1;
    foreach (spare[i]) act(row_key(0, 1, spare[i]));
    wait_ops();
    run(300);
    errs = rd_errors;
    force_rd.push_back(CRSP_UNCORR);
    hold_read.delete(rline);
    while (rd_errors == errs) @(negedge clk);
    run(20);
    reads_prior = reads_of(rline);
    act(r2key);
    run(200);
    hold_all_writes = 1'b0;
    drain();
    expect_last_count(rkey, int'(thr.t_h), "rcc_repair_serves_miss failed row");
    expect_last_count(r2key, int'(thr.t_h), "rcc_repair_serves_miss served row");
    if (reads_of(rline) != reads_prior)
      fail("rcc_repair_serves_miss: the line was read while its repair was pending");
  endtask

  // A repair that fails is sent again and LOSS_RCC stays low. Even rounds
  // repair a failed read, odd rounds a failed INIT write.
  task automatic test_repair_fails();
    careful_pct = 0;
    for (int round = 0; round <= 2 * SLOTS_PER_RANK; round++) begin
      int r;
      int pulses;
      int losses;
      int locals;
      int writes_seen;
      longint rkey;
      longint rline;
      longint reads_prior;
      longint start;
      r = random_group_row(0, 2);
      rkey = row_key(0, 2, r);
      rline = line_of_key(rkey);
      pulses = line_pulses;
      losses = loss_pulses;
      locals = local_pulses;
      start = cycle;
      if (round % 2 == 0) begin
        settle(row_key(0, 2, other_line_row(r)));
        drain();
        hold_read[rline] = 1'b1;
        reads_prior = reads_of(rline);
        settle(rkey);
        wait_read(rline, reads_prior);
        pulses = line_pulses;
        locals = local_pulses;
        start = cycle;
        force_rd.push_back(CRSP_UNCORR);
        fail_writes[rline] = 1;
        hold_read.delete(rline);
      end else begin
        fail_writes[rline] = 2;
        settle(row_key(0, 2, other_line_row(r)));
      end
      drain();
      if (round % 2 == 0) expect_last_count(rkey, int'(thr.t_h), "rcc_repair_fails");
      if (fail_writes.exists(rline)) begin
        fail($sformatf("rcc_repair_fails round %0d: %0d expected writes of the line never came",
                       round, fail_writes[rline]));
        fail_writes.delete(rline);
      end
      if (loss_pulses != losses)
        fail($sformatf(
             "rcc_repair_fails round %0d: %0d LOSS_RCC pulses", round, loss_pulses - losses));
      // The failed INIT write and the failed repair are local losses, a
      // failed read is not
      if (local_pulses - locals != 1 + round % 2)
        fail($sformatf("rcc_repair_fails round %0d: %0d STAT_LOSS_LOCAL pulses, expected %0d",
                       round, local_pulses - locals, 1 + round % 2));
      if (line_pulses - pulses != 2)
        fail($sformatf("rcc_repair_fails round %0d: %0d ERR_RCT_LINE pulses", round,
                       line_pulses - pulses));
      writes_seen = 0;
      foreach (write_log[i]) begin
        if (write_log[i].key == rline && write_log[i].at >= start &&
            $countones(write_log[i].req.mask) > 1) begin
          writes_seen++;
        end
      end
      // The failed repair and its second one, after the INIT write in odd rounds
      if (writes_seen != 2 + round % 2)
        fail($sformatf(
             "rcc_repair_fails round %0d: %0d multi-byte writes of the line, expected %0d",
             round,
             writes_seen,
             2 + round % 2
             ));
      flip_epoch(1'b0);
      run(RCC_SETS + 50);
    end
  endtask

  // STAT_RCC_HIT and STAT_RCC_MISS, one rank alone so that no pulses merge
  task automatic test_stats();
    longint key;
    longint cold;
    int hits_before;
    int misses_before;
    pool_random(16, 8);
    pool[1].delete();
    dec_pct = 30;
    gen_on = 1'b1;
    run(20000);
    gen_on = 1'b0;
    drain();
    if (hits + misses != incs_accepted + decs_current) begin
      fail($sformatf(
           "%0d hit and %0d miss pulses for %0d increments and %0d decrements",
           hits,
           misses,
           incs_accepted,
           decs_current
           ));
    end
    key = pool[0][0];
    settle(key);
    drain();
    hits_before   = hits;
    misses_before = misses;
    settle(key);
    drain();
    if (hits - hits_before != 1 || misses - misses_before != 0)
      fail($sformatf(
           "INC of a cached row: %0d hit and %0d miss pulses", hits - hits_before, misses - misses_before
           ));
    do cold = (key / GROUP_ROWS) * GROUP_ROWS + $urandom_range(GROUP_ROWS - 1);
    while (pool[0].find_first_index(k) with (k == cold).size() > 0);
    hits_before   = hits;
    misses_before = misses;
    settle(cold);
    drain();
    if (hits - hits_before != 0 || misses - misses_before != 1)
      fail($sformatf(
           "INC of an uncached row: %0d hit and %0d miss pulses", hits - hits_before, misses - misses_before
           ));
  endtask

  // Responses to requests lost in a reset come back afterwards with their
  // old tags, before the unit issues anything, and must be dropped
  task automatic test_reset_stray();
    pool_sets(4, 64);
    rd_lat_min = 50;
    rd_lat_max = 300;
    gen_on = 1'b1;
    for (int i = 0; i < 5; i++) begin
      logic [META_CTAG_W-1:0] tags[$];
      run($urandom_range(3000, 1000));
      foreach (outstanding[j]) tags.push_back(outstanding[j].req.ctag);
      if (rsp_req != null) tags.push_back(rsp_req.req.ctag);
      if (tags.size() == 0) fail("rcc_reset_stray: no request outstanding at the reset");
      gen_on = 1'b0;
      apply_reset($urandom_range(5, 1), 1'b0);
      // The unit issues nothing during its set sweep, which these fit in
      tags.shuffle();
      foreach (tags[j]) if (j < RCC_SETS / 4) stray_tags.push_back(tags[j]);
      while (stray_tags.size() > 0 || mrsp_valid) @(negedge clk);
      gen_on = 1'b1;
    end
    run(4000);
  endtask

  // After a boundary the scrub may starve under traffic, but RCC_SETS free S0
  // cycles later it must be done, or the next boundary pulses LOSS_RCC
  task automatic test_scrub_gap();
    pool_random(8, 8);
    gap_pct = 0;
    burst_pct = 10;
    cnt_ready_pct = 100;
    mreq_ready_pct = 100;
    rd_lat_min = 4;
    rd_lat_max = 8;
    wr_lat_min = 4;
    wr_lat_max = 8;
    queue_max = 8;
    foreach (gap_min[r]) gap_min[r] = 1;
    for (int i = 0; i < 12; i++) begin
      gen_on = 1'b1;
      run($urandom_range(400, 50));
      flip_epoch(1'b0);
      run($urandom_range(300, 10));
      gen_on = 1'b0;
      while (busy()) @(negedge clk);
      run(RCC_SETS + 8);
    end

    // A boundary before the scrub is done pulses LOSS_RCC. Entries two epochs
    // old may then alias, so the two epochs around it use other groups than
    // the epoch before. The assertion on that boundary is off for it.
    for (int i = 0; i < 4; i++) begin
      int expected;
      gen_on = 1'b1;
      run($urandom_range(400, 100));
      gen_on = 1'b0;
      while (busy()) @(negedge clk);
      run(RCC_SETS + 8);
      pool_fresh(8, 8);
      flip_epoch(1'b0);
      gen_on = 1'b1;
      run($urandom_range(RCC_SETS / 4, 2));
      expected = loss_expected;
      loss_expected++;
      $assertoff(0, dut);
      flip_epoch(1'b0);
      run(4);
      $asserton(0, dut);
      if (loss_expected != expected) begin
        fail("no LOSS_RCC at a boundary before the scrub was done");
        loss_expected = expected;
      end
      run($urandom_range(400, 100));
      gen_on = 1'b0;
      while (busy()) @(negedge clk);
      run(RCC_SETS + 8);
      flip_epoch(1'b0);
    end
    gen_on = 1'b1;
    run(1000);
  endtask

  task automatic test_dec_race();
    pool_sets(4, 64);
    dec_pct = 70;
    dec_odd_pct = 15;
    rd_lat_min = 10;
    rd_lat_max = 150;
    gen_on = 1'b1;
    run(30000);
  endtask

  task automatic test_epoch();
    pool_sets(4, 80);
    dec_pct = 40;
    dec_old_pct = 30;
    wr_lat_min = 20;
    wr_lat_max = 300;
    queue_max = 6;
    gen_on = 1'b1;
    for (int i = 0; i < 8; i++) begin
      run($urandom_range(6000, 4000));
      flip_epoch(1'b1);
    end
    run(3000);
  endtask

  task automatic test_errors();
    crsp_status_e classes[4] = '{CRSP_UNCORR, CRSP_POISONED, CRSP_TIMEOUT, CRSP_REFUSED};
    pool_sets(4, 64);
    dec_pct = 20;
    burst_pct = 20;
    stray_pct = $test$plusargs("no_stray") ? 0 : 2;
    gen_on = 1'b1;
    // Each class alone, then all together
    foreach (classes[c]) begin
      err_classes.delete();
      err_classes.push_back(classes[c]);
      rd_err_pct = 10;
      wr_err_pct = 5;
      run(6000);
    end
    err_classes.delete();
    foreach (classes[c]) err_classes.push_back(classes[c]);
    run(8000);
    rd_err_pct = 0;
    wr_err_pct = 0;
  endtask

  // Single-bit errors at random positions of the way words are corrected and
  // written back: no count changes, nothing is lost
  task automatic test_ecc_single();
    pool_sets(4, 48);
    gen_on = 1'b1;
    run(3000);
    for (int i = 0; i < 12; i++) begin
      @(negedge clk);
      ram_inject.bit_pos = 8'($urandom_range(255));
      ram_inject.single[RAMI_RCC] = 1'b1;
      single_inject_used++;
      @(negedge clk);
      ram_inject.single[RAMI_RCC] = 1'b0;
      run(1500);
    end
    if (corrected_pulses == 0) fail("no STAT_RAM_CORRECTED after single-bit injections");
    if (parity_pulses != 0) fail("a single-bit error was reported as uncorrectable");
    if (local_pulses != 0) fail("a single-bit error was counted as a local loss");
  endtask

  task automatic test_parity();
    pool_sets(4, 48);
    gen_on = 1'b1;
    run(3000);
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      ram_inject.multi[RAMI_RCC] = 1'b1;
      ram_inject_used++;
      @(negedge clk);
      ram_inject.multi[RAMI_RCC] = 1'b0;
      run(3000);
    end
  endtask

  task automatic test_backpressure();
    pool_sets(4, 64);
    cnt_ready_pct = 30;
    mreq_ready_pct = 30;
    dec_pct = 30;
    gen_on = 1'b1;
    for (int i = 0; i < 10; i++) begin
      run(2000);
      cnt_stall = $urandom_range(600, 100);
      run(1000);
      mreq_stall = $urandom_range(600, 100);
    end
  endtask

  task automatic test_reset();
    pool_sets(4, 64);
    careful_pct = 100;
    dec_pct = 30;
    gen_on = 1'b1;
    for (int i = 0; i < 5; i++) begin
      run($urandom_range(3000, 500));
      apply_reset($urandom_range(5, 1), 1'b1);
    end
    run(4000);
  endtask

  // Both ranks at one operation every other cycle on cached rows
  task automatic test_full_rate();
    pool_random(4, 8);
    gap_pct = 0;
    burst_pct = 0;
    cnt_ready_pct = 100;
    mreq_ready_pct = 100;
    rd_lat_min = 4;
    rd_lat_max = 8;
    wr_lat_min = 4;
    wr_lat_max = 8;
    dec_pct = 0;
    queue_max = 8;
    gen_on = 1'b1;
    run(3000);
    measure = 1'b1;
    run(5000);
    measure = 1'b0;
    if (op_stall_cycles * 20 > op_offer_cycles) begin
      fail($sformatf(
           "at full rate on cached rows, %0d of %0d offered cycles were stalled",
           op_stall_cycles,
           op_offer_cycles
           ));
    end
    // Then bursts on every cycle with misses
    pool_random(16, 16);
    foreach (gap_min[r]) gap_min[r] = 1;
    run(8000);
  endtask

  initial begin
    test_name = `TB_STRING(`TB_TEST);
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%d", trace_from));
    void'($urandom(seed));
    defaults();

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.refs_per_epoch = REF_CNT_W'(REFS_PER_EPOCH_DEFAULT);
    cfg.trefi = TREFI_W'(TREFI_DEFAULT);
    cfg.meta_timeout = 16'd1000;
    cfg.table_base = row_t'(TABLE_BASE_DEFAULT);
    cfg.quar_base = row_t'(QUAR_BASE_DEFAULT);
    if (test_name == "random_mix" && seed % 2 == 0) begin
      cfg.table_base = row_t'(TABLE_BASE_DEFAULT - 4 * GROUP_ROWS);
    end
    set_thresholds(T_RH_DEFAULT, T_G_DEFAULT);
    if (test_name inside {"dec_race", "errors", "epoch"})
      set_thresholds($urandom_range(300, 140), 20);
    epoch_info = '0;
    ram_inject = '0;
    op_valid   = '0;
    dec_valid  = 1'b0;
    mrsp_valid = 1'b0;
    cnt_ready  = '0;
    mreq_ready = 1'b0;
    foreach (bound_hist[i]) foreach (bound_hist[i][b]) bound_hist[i][b] = 0;
    #2 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    epoch_info.failsafe = 1'b1;

    case (test_name)
      "random_mix": test_random_mix();
      "set_pressure": test_set_pressure();
      "shared_line": test_shared_line();
      "init_window": test_init_window();
      "wb_behind_init": test_wb_behind_init();
      "repair_holds_response": test_repair_holds_response();
      "owner_gone_at_boundary": test_owner_gone_at_boundary();
      "share_after_response": test_share_after_response();
      "write_order_dropped": test_write_order_dropped();
      "dec_race": test_dec_race();
      "epoch": test_epoch();
      "errors": test_errors();
      "parity": test_parity();
      "ecc_single": test_ecc_single();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "full_rate": test_full_rate();
      "inc_without_init": test_inc_without_init();
      "init_keeps_cached": test_init_keeps_cached();
      "failed_read_merged_dec": test_failed_read_merged_dec();
      "repair_serves_miss": test_repair_serves_miss();
      "repair_fails": test_repair_fails();
      "stats": test_stats();
      "reset_stray": test_reset_stray();
      "scrub_gap": test_scrub_gap();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    final_checks(64);
    if (errors != 0) $fatal(1, "tb_rhm_rcc %s: %0d failures", test_name, errors);
    $display("PASS tb_rhm_rcc");
    $finish;
  end

endmodule
