// rhm_meta against a front-end model and per-request scoreboard
//
// TB_TEST (or +test=NAME) picks the test, +seed=N the random stream, and TB_LOW_BASE moves
// the reserved region to the middle of the bank.

`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST random
`endif

module tb_rhm_meta;
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned NC = NUM_META_CLIENTS;
  localparam int unsigned TIMEOUT = 700;
  localparam int unsigned DUE_WINDOW = 40;
  localparam int unsigned CREDIT_WINDOW = 64;
  localparam int unsigned MAX_CTAGS = 1 << META_CTAG_W;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef enum int {
    REC_SENT,
    REC_ISSUED,
    REC_ANSWERED,
    REC_TIMED_OUT
  } rec_state_e;

  typedef enum int {
    FE_NORMAL,
    FE_LATE,
    FE_LOST
  } fe_kind_e;

  typedef struct {
    int unsigned client;
    int unsigned ctag;
    meta_creq_t req;
    bit in_region;
    rec_state_e state;
    bit expect_timeout;
    rsp_status_e status;
    logic [LINE_BITS-1:0] data;
    longint unsigned sent;
    longint unsigned received;
  } rec_t;

  typedef struct {
    meta_req_t req;
    int unsigned serial;
    longint unsigned due;
    fe_kind_e kind;
  } held_t;

  logic clk = 1'b0;
  logic rst_ni;
  static_cfg_t cfg;
  logic [NC-1:0] creq_valid;
  logic [NC-1:0] creq_ready;
  meta_creq_t [NC-1:0] creq;
  logic [NC-1:0] crsp_valid;
  logic [NC-1:0] crsp_ready;
  meta_crsp_t [NC-1:0] crsp;
  logic meta_req_valid;
  logic meta_req_ready;
  meta_req_t meta_req;
  logic meta_rsp_valid;
  logic meta_rsp_ready;
  meta_rsp_t meta_rsp;
  logic meta_idle;
  evt_cnt_t [NUM_RANKS-1:0] fifo_meta;
  logic due_query_valid;
  row_addr_t due_query;
  logic due_hit;
  logic [NUM_BANKS-1:0] room;
  err_vec_t err;
  stat_vec_t stat;

  always #5 clk = ~clk;

  rhm_meta dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .creq_valid_i     (creq_valid),
      .creq_ready_o     (creq_ready),
      .creq_i           (creq),
      .crsp_valid_o     (crsp_valid),
      .crsp_ready_i     (crsp_ready),
      .crsp_o           (crsp),
      .meta_req_valid_o (meta_req_valid),
      .meta_req_ready_i (meta_req_ready),
      .meta_req_o       (meta_req),
      .meta_rsp_valid_i (meta_rsp_valid),
      .meta_rsp_ready_o (meta_rsp_ready),
      .meta_rsp_i       (meta_rsp),
      .meta_idle_i      (meta_idle),
      .fifo_meta_i      (fifo_meta),
      .due_query_valid_o(due_query_valid),
      .due_query_o      (due_query),
      .due_hit_i        (due_hit),
      .room_i           (room),
      .err_o            (err),
      .stat_o           (stat)
  );

  // Knobs
  string test_name;
  int unsigned seed;
  int unsigned p_send[NC];
  int unsigned p_outside;
  int unsigned p_burst;
  int unsigned p_fe_ready;
  int unsigned p_crsp_ready;
  int unsigned p_late;
  int unsigned p_lost;
  int unsigned max_latency;
  int unsigned p_due;
  bit random_fifo;
  bit gen_enable;
  fe_kind_e force_kind[$];
  int unsigned force_latency;

  // Scoreboard
  rec_t recs[int unsigned];
  int unsigned next_serial;
  int unsigned ctag_serial[NC][MAX_CTAGS];
  bit ctag_busy[NC][MAX_CTAGS];
  meta_creq_t queue[NC][$];
  int unsigned queue_serial[NC][$];
  int unsigned last_issued[NC];
  int unsigned burst_left[NC];
  line_addr_t burst_line[NC];
  longint unsigned cycle;
  int unsigned errors;

  // Front end
  held_t held[$];
  logic [LINE_BITS-1:0] memory[longint unsigned];
  int unsigned rsp_serial;
  bit rsp_bogus;
  bit fe_rsp_valid;
  int bank_lock[NUM_BANKS];
  bit fe_startup;
  int unsigned bogus_tag[$];

  // Due rows and credits
  bit due_now[longint unsigned];
  longint unsigned due_since[longint unsigned];
  row_addr_t due_rows[$];
  int unsigned fifo_hist[NUM_RANKS][CREDIT_WINDOW];

  // Expected and seen reports
  int unsigned exp_err[NUM_ERR];
  int unsigned got_err[NUM_ERR];
  int unsigned exp_stat[NUM_STAT];
  int unsigned got_stat[NUM_STAT];
  int unsigned issued_count;
  int unsigned answered_count;
  int unsigned refused_count;
  int unsigned timeout_count;
  int unsigned max_open[NUM_RANKS];
  int unsigned held_by_due;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    $error("[%0d] %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Regions of each client, from the specification's table
  function automatic bit in_range(int unsigned row, int unsigned lo, int unsigned count);
    return (row >= lo) && (row < lo + count);
  endfunction

  function automatic bit region_ok(int unsigned client, int unsigned row);
    int unsigned tb;
    int unsigned qb;
    tb = cfg.table_base;
    qb = cfg.quar_base;
    case (client)
      CLIENT_RCC: return in_range(row, tb + RCT_ROW_OFFSET, RCT_DRAM_ROWS);
      CLIENT_WALK:
      return in_range(
          row, tb + FPT_ROW_OFFSET, FPT_DRAM_ROWS
      ) || in_range(
          row, tb + FPT_MIRROR_ROW_OFFSET, FPT_DRAM_ROWS
      );
      CLIENT_INIT: return in_range(row, tb, TABLE_ROWS);
      default:
      return (row < qb) || in_range(
          row, qb, 2 * QUAR_ROWS_PER_HALF
      ) || in_range(
          row, tb + FPT_ROW_OFFSET, TABLE_ROWS_USED - FPT_ROW_OFFSET
      );
    endcase
  endfunction

  function automatic bit table_row(int unsigned row);
    return in_range(row, cfg.table_base, TABLE_ROWS);
  endfunction

  function automatic longint unsigned row_key(rank_t rank, bg_t bg, ba_t ba, row_t row);
    row_addr_t addr;
    addr = '{rank: rank, bg: bg, ba: ba, row: row};
    return longint'(addr);
  endfunction

  function automatic int unsigned line_bank(line_addr_t line);
    return int'(bank_of(line.rank, line.bg, line.ba));
  endfunction

  // Address generation: a few banks, rows and columns so that lines collide
  function automatic row_t pick_row(int unsigned client, bit in_bounds);
    int unsigned tb;
    int unsigned qb;
    int unsigned row;
    tb = cfg.table_base;
    qb = cfg.quar_base;
    if (!in_bounds) begin
      case ($urandom_range(
          3
      ))
        0: row = tb + TABLE_ROWS - 1;
        1: row = tb + FPT_ROW_OFFSET;
        2: row = qb;
        default: row = $urandom_range(40);
      endcase
      return row_t'(row);
    end
    case (client)
      CLIENT_RCC:  row = tb + RCT_ROW_OFFSET + $urandom_range(RCT_DRAM_ROWS - 1) % 3;
      CLIENT_WALK: row = tb + FPT_ROW_OFFSET + $urandom_range(3) * FPT_DRAM_ROWS / 2;
      CLIENT_INIT: row = tb + $urandom_range(5);
      default: begin
        case ($urandom_range(
            3
        ))
          0: row = $urandom_range(3);
          1: row = qb + $urandom_range(2);
          2: row = tb + FPT_ROW_OFFSET + $urandom_range(2);
          default: row = tb + RPT_ROW_OFFSET;
        endcase
      end
    endcase
    return row_t'(row);
  endfunction

  function automatic meta_creq_t make_req(int unsigned client, bit in_bounds);
    meta_creq_t req;
    req.op = chance(50) ? META_WR : META_RD;
    req.addr.rank = rank_t'($urandom_range(NUM_RANKS - 1));
    req.addr.bg = bg_t'($urandom_range(1));
    req.addr.ba = ba_t'($urandom_range(1));
    req.addr.row = pick_row(client, in_bounds);
    req.addr.col = col_t'($urandom_range(3));
    for (int unsigned word = 0; word < LINE_BITS / 32; word++) begin
      req.data[32*word+:32] = $urandom;
    end
    req.mask   = {$urandom, $urandom};
    req.poison = chance(5);
    req.burst  = BURST_NONE;
    req.ctag   = '0;
    return req;
  endfunction

  // Queue a request for a client; the serial number travels in data[31:0]
  task automatic enqueue(int unsigned client, meta_creq_t req);
    req.data[31:0] = next_serial;
    queue[client].push_back(req);
    queue_serial[client].push_back(next_serial);
    next_serial++;
  endtask

  task automatic generate_traffic();
    for (int unsigned client = 0; client < NC; client++) begin
      meta_creq_t req;
      if (queue[client].size() > 2) continue;
      if (burst_left[client] != 0) begin
        req = make_req(client, 1'b1);
        req.addr = burst_line[client];
        req.addr.col = col_t'(burst_line[client].col + 1);
        burst_line[client] = req.addr;
        req.burst = (burst_left[client] == 1) ? BURST_LAST : BURST_NEXT;
        burst_left[client]--;
        enqueue(client, req);
      end else if (gen_enable && chance(p_send[client])) begin
        req = make_req(client, !chance(p_outside));
        if (((client == CLIENT_COPY) || (client == CLIENT_INIT)) && chance(p_burst)) begin
          req.burst = BURST_FIRST;
          req.addr.col = col_t'($urandom_range(8));
          burst_left[client] = 1 + $urandom_range(4);
          burst_line[client] = req.addr;
        end
        enqueue(client, req);
      end
    end
  endtask

  // Client request drivers
  task automatic drive_clients();
    for (int unsigned client = 0; client < NC; client++) begin
      if (creq_valid[client] && creq_ready[client]) begin
        rec_t rec;
        int unsigned serial;
        serial = creq[client].data[31:0];
        rec.client = client;
        rec.ctag = creq[client].ctag;
        rec.req = creq[client];
        rec.in_region = region_ok(client, creq[client].addr.row);
        rec.state = REC_SENT;
        rec.expect_timeout = 1'b0;
        rec.sent = cycle;
        recs[serial] = rec;
        ctag_busy[client][rec.ctag] = 1'b1;
        ctag_serial[client][rec.ctag] = serial;
        void'(queue[client].pop_front());
        void'(queue_serial[client].pop_front());
        creq_valid[client] <= 1'b0;
      end
    end

    for (int unsigned client = 0; client < NC; client++) begin
      bit busy;
      busy = creq_valid[client] && !creq_ready[client];
      if (!busy && (queue[client].size() != 0)) begin
        int unsigned ctag;
        bit found;
        meta_creq_t req;
        found = 1'b0;
        ctag  = $urandom_range(MAX_CTAGS - 1);
        for (int unsigned step = 0; step < MAX_CTAGS; step++) begin
          if (!found && !ctag_busy[client][(ctag+step)%MAX_CTAGS]) begin
            ctag  = (ctag + step) % MAX_CTAGS;
            found = 1'b1;
          end
        end
        if (found) begin
          req = queue[client][0];
          req.ctag = ctag;
          ctag_busy[client][ctag] = 1'b1;
          creq[client] <= req;
          creq_valid[client] <= 1'b1;
        end
      end
    end
  endtask

  // Client responses against the scoreboard
  task automatic check_client_responses();
    for (int unsigned client = 0; client < NC; client++) begin
      if (crsp_valid[client] && crsp_ready[client]) begin
        int unsigned ctag;
        int unsigned serial;
        ctag = crsp[client].ctag;
        if (!ctag_busy[client][ctag] || !recs.exists(ctag_serial[client][ctag])) begin
          fail($sformatf("client %0d response for idle ctag %0d", client, ctag));
        end else begin
          rec_t rec;
          serial = ctag_serial[client][ctag];
          rec = recs[serial];
          if (!rec.in_region) begin
            if (crsp[client].status != CRSP_REFUSED || rec.state != REC_SENT) begin
              fail($sformatf(
                   "serial %0d outside region: status %0d state %0d",
                   serial,
                   crsp[client].status,
                   rec.state
                   ));
            end
            refused_count++;
            exp_err[ERR_META_REGION]++;
          end else if (rec.expect_timeout) begin
            if (crsp[client].status != CRSP_TIMEOUT) begin
              fail($sformatf("serial %0d expected time-out, got %0d", serial, crsp[client].status));
            end else if (cycle < rec.sent + TIMEOUT ||
                         cycle > rec.received + TIMEOUT + 8 * META_TAGS + 64) begin
              fail($sformatf(
                   "serial %0d time-out at %0d, sent %0d received %0d",
                   serial,
                   cycle,
                   rec.sent,
                   rec.received
                   ));
            end
            timeout_count++;
            exp_err[ERR_META_TIMEOUT]++;
          end else if (rec.state != REC_ANSWERED) begin
            fail(
                $sformatf(
                "serial %0d response %0d before the front end answered", serial, crsp[client].status
                ));
          end else begin
            if (crsp[client].status != crsp_status_e'({1'b0, rec.status})) begin
              fail($sformatf(
                   "serial %0d status %0d, expected %0d", serial, crsp[client].status, rec.status));
            end
            if (crsp[client].data != rec.data) begin
              fail($sformatf("serial %0d data mismatch", serial));
            end
            answered_count++;
            exp_stat[STAT_RSP_OK+int'(rec.status)]++;
          end
          recs.delete(serial);
          ctag_busy[client][ctag] = 1'b0;
        end
      end
      crsp_ready[client] <= chance(p_crsp_ready);
    end
  endtask

  function automatic logic [LINE_BITS-1:0] read_line(line_addr_t line);
    longint unsigned key;
    key = longint'(line);
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  task automatic write_line(meta_req_t req);
    logic [LINE_BITS-1:0] value;
    value = read_line(req.addr);
    for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (req.mask[byte_index]) value[8*byte_index+:8] = req.data[8*byte_index+:8];
    end
    memory[longint'(req.addr)] = value;
  endtask

  function automatic int unsigned fifo_min(int unsigned rank);
    int unsigned value;
    value = fifo_hist[rank][0];
    for (int unsigned index = 1; index < CREDIT_WINDOW; index++) begin
      if (fifo_hist[rank][index] < value) value = fifo_hist[rank][index];
    end
    return value;
  endfunction

  // Front end: checks every request it accepts
  task automatic accept_request();
    int unsigned serial;
    int unsigned bank;
    held_t entry;
    rec_t rec;
    bit opens;
    serial = meta_req.data[31:0];
    bank   = line_bank(meta_req.addr);
    opens  = (meta_req.burst != BURST_NEXT) && (meta_req.burst != BURST_LAST);
    issued_count++;

    if (fe_startup) fail("request issued before the front end reported idle");
    foreach (held[index]) begin
      if (held[index].req.tag == meta_req.tag) fail($sformatf("tag %0d reused", meta_req.tag));
      if (held[index].req.addr == meta_req.addr) begin
        fail($sformatf("two requests to line %h", meta_req.addr));
      end
    end

    if (!recs.exists(serial) || recs[serial].state != REC_SENT) begin
      fail($sformatf("request with serial %0d not expected", serial));
      return;
    end
    rec = recs[serial];
    if (!rec.in_region) fail($sformatf("serial %0d outside its region reached DRAM", serial));
    if (meta_req.op != rec.req.op || meta_req.addr != rec.req.addr ||
        meta_req.data != rec.req.data || meta_req.mask != rec.req.mask ||
        meta_req.poison != rec.req.poison || meta_req.burst != rec.req.burst) begin
      fail($sformatf("serial %0d fields changed", serial));
    end
    if (serial < last_issued[rec.client]) begin
      fail($sformatf("client %0d serial %0d after %0d", rec.client, serial, last_issued[rec.client]
           ));
    end
    last_issued[rec.client] = serial;

    // Burst lock
    if (bank_lock[bank] >= 0 && bank_lock[bank] != int'(rec.client)) begin
      fail($sformatf(
           "bank %0d burst of client %0d interleaved by client %0d",
           bank,
           bank_lock[bank],
           rec.client
           ));
    end
    if (meta_req.burst == BURST_FIRST) bank_lock[bank] = rec.client;
    if (meta_req.burst == BURST_LAST) bank_lock[bank] = -1;

    // Due table rows
    if (opens && table_row(meta_req.addr.row)) begin
      longint unsigned key;
      key = row_key(meta_req.addr.rank, meta_req.addr.bg, meta_req.addr.ba, meta_req.addr.row);
      if (due_now.exists(key) && due_now[key] && (cycle > due_since[key] + DUE_WINDOW)) begin
        fail($sformatf("request to row %0d due since %0d", meta_req.addr.row, due_since[key]));
      end
    end

    // Credits
    if (opens) begin
      int unsigned open;
      open = 1;
      foreach (held[index]) begin
        if (held[index].req.addr.rank == meta_req.addr.rank && held[index].kind != FE_LOST &&
            held[index].req.burst != BURST_NEXT && held[index].req.burst != BURST_LAST) begin
          open++;
        end
      end
      if (open + fifo_min(meta_req.addr.rank) > META_CREDITS) begin
        fail($sformatf(
             "rank %0d: %0d open requests with %0d in the tracker FIFO",
             meta_req.addr.rank,
             open,
             fifo_min(
                 meta_req.addr.rank
             )
             ));
      end
      if (open > max_open[meta_req.addr.rank]) max_open[meta_req.addr.rank] = open;
    end

    entry.req = meta_req;
    entry.serial = serial;
    if (force_kind.size() != 0) begin
      entry.kind = force_kind.pop_front();
    end else if (chance(p_lost)) begin
      entry.kind = FE_LOST;
    end else if (chance(p_late)) begin
      entry.kind = FE_LATE;
    end else begin
      entry.kind = FE_NORMAL;
    end
    case (entry.kind)
      FE_NORMAL: entry.due = cycle + 1 + $urandom_range(max_latency);
      FE_LATE:   entry.due = cycle + TIMEOUT + force_latency + $urandom_range(200);
      default:   entry.due = cycle + TIMEOUT / 2 + $urandom_range(200);
    endcase
    held.push_back(entry);
    recs[serial].state = REC_ISSUED;
    recs[serial].received = cycle;
    recs[serial].expect_timeout = entry.kind != FE_NORMAL;
  endtask

  task automatic front_end();
    if (meta_req_valid && meta_req_ready) accept_request();
    meta_req_ready <= chance(p_fe_ready);

    // Response handshake
    if (meta_rsp_valid && meta_rsp_ready) begin
      if (rsp_bogus) begin
        if (!fe_startup) exp_err[ERR_META_TAG]++;
      end else begin
        held_t entry;
        int index;
        index = -1;
        foreach (held[position]) if (held[position].serial == rsp_serial) index = position;
        entry = held[index];
        held.delete(index);
        if (entry.kind == FE_LATE) begin
          if (!fe_startup) exp_err[ERR_META_TAG]++;
        end else if (!fe_startup && recs.exists(entry.serial)) begin
          recs[entry.serial].state  = REC_ANSWERED;
          recs[entry.serial].status = meta_rsp.status;
          recs[entry.serial].data   = meta_rsp.data;
        end
      end
      fe_rsp_valid = 1'b0;
    end

    // Lost requests leave without a response
    for (int index = held.size() - 1; index >= 0; index--) begin
      if (held[index].kind == FE_LOST && cycle >= held[index].due) held.delete(index);
    end

    // Next response: a bogus tag, or any held request that is due, in any order
    if (!fe_rsp_valid) begin
      int candidates[$];
      meta_rsp_t rsp;
      foreach (held[index]) begin
        if (held[index].kind != FE_LOST && cycle >= held[index].due) candidates.push_back(index);
      end
      if (bogus_tag.size() != 0) begin
        rsp.tag = bogus_tag.pop_front();
        rsp.data = {LINE_BITS / 32{$urandom}};
        rsp.status = RSP_OK;
        rsp_bogus = 1'b1;
        meta_rsp <= rsp;
        fe_rsp_valid = 1'b1;
      end else if (candidates.size() != 0) begin
        held_t entry;
        int unsigned roll;
        entry = held[candidates[$urandom_range(candidates.size()-1)]];
        roll = $urandom_range(99);
        rsp.tag = entry.req.tag;
        rsp.status = roll < 70 ? RSP_OK : roll < 80 ? RSP_CORRECTED : roll < 90 ? RSP_UNCORR :
            RSP_POISONED;
        if (entry.req.op == META_WR) begin
          write_line(entry.req);
          rsp.data = {LINE_BITS / 32{$urandom}};
        end else begin
          rsp.data = read_line(entry.req.addr);
        end
        rsp_serial = entry.serial;
        rsp_bogus  = 1'b0;
        meta_rsp <= rsp;
        fe_rsp_valid = 1'b1;
      end
    end
    meta_rsp_valid <= fe_rsp_valid;
  endtask

  // Idle as the front end sees it after this edge
  task automatic update_idle();
    meta_idle <= (held.size() == 0) && !fe_rsp_valid;
    if (meta_idle) fe_startup = 1'b0;
  endtask

  // Due rows: a few table rows flip between due and not due
  task automatic update_due();
    if (due_query_valid) begin
      longint unsigned key;
      key = row_key(due_query.rank, due_query.bg, due_query.ba, due_query.row);
      due_hit <= due_now.exists(key) && due_now[key];
    end else begin
      due_hit <= 1'b0;
    end
    if ((cycle % 300) == 0) begin
      foreach (due_rows[index]) begin
        longint unsigned key;
        bit value;
        key = row_key(due_rows[index].rank, due_rows[index].bg, due_rows[index].ba,
                      due_rows[index].row);
        value = chance(p_due);
        if (value && !(due_now.exists(key) && due_now[key])) due_since[key] = cycle;
        due_now[key] = value;
      end
    end
  endtask

  task automatic update_credits();
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      for (int unsigned index = CREDIT_WINDOW - 1; index > 0; index--) begin
        fifo_hist[rank][index] = fifo_hist[rank][index-1];
      end
      fifo_hist[rank][0] = fifo_meta[rank];
      if (random_fifo && (cycle % 500) == 250) begin
        fifo_meta[rank] <= evt_cnt_t'($urandom_range(META_CREDITS));
      end
    end
  endtask

  task automatic count_reports();
    for (int unsigned index = 0; index < NUM_ERR; index++) if (err[index]) got_err[index]++;
    for (int unsigned index = 0; index < NUM_STAT; index++) if (stat[index]) got_stat[index]++;
  endtask

  // One synchronous step of every model
  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      if (creq_ready != '0 || meta_rsp_ready) fail("ready high in reset");
      front_end();
      update_idle();
    end else begin
      count_reports();
      check_client_responses();
      front_end();
      update_idle();
      update_due();
      update_credits();
      generate_traffic();
      drive_clients();
    end
  end

  // Block-only reset: the front end keeps what it holds and the clients restart
  task automatic block_reset(int unsigned cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    creq_valid = '0;
    recs.delete();
    for (int unsigned client = 0; client < NC; client++) begin
      queue[client].delete();
      queue_serial[client].delete();
      burst_left[client]  = 0;
      last_issued[client] = 0;
      for (int unsigned ctag = 0; ctag < MAX_CTAGS; ctag++) ctag_busy[client][ctag] = 1'b0;
    end
    foreach (held[index]) held[index].kind = (held[index].kind == FE_LOST) ? FE_LOST : FE_LATE;
    foreach (bank_lock[bank]) bank_lock[bank] = -1;
    fe_startup = 1'b1;
    exp_err = '{default: 0};
    got_err = '{default: 0};
    exp_stat = '{default: 0};
    got_stat = '{default: 0};
    repeat (cycles) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  task automatic wait_quiet(int unsigned limit);
    int unsigned count;
    count = 0;
    while (count < limit) begin
      @(negedge clk);
      count++;
      if (recs.size() == 0 && held.size() == 0 && !meta_rsp_valid &&
          queue[0].size() + queue[1].size() + queue[2].size() + queue[3].size() == 0) begin
        repeat (20) @(negedge clk);
        return;
      end
    end
    foreach (recs[serial]) begin
      $display("open serial %0d client %0d ctag %0d state %0d row %0d burst %0d sent %0d", serial,
               recs[serial].client, recs[serial].ctag, recs[serial].state,
               recs[serial].req.addr.row, recs[serial].req.burst, recs[serial].sent);
    end
    $display(
        "dut head %b in %b checked %b region %b conflict %b due_clear %b lock %b startup %b valid %h zombies %h dead %h free %b open %p fifo %p idle %b",
        dut.head_valid_q, dut.in_valid_q, dut.checked_q, dut.region_ok_q, dut.conflict_q,
        dut.due_clear_q, dut.lock_valid_q, dut.u_tags.startup_q, dut.u_tags.ent_valid_q,
        dut.u_tags.ent_zombie_q, dut.u_tags.dead_q, dut.u_tags.free_avail_q, dut.open_cnt_q,
        fifo_meta, meta_idle);
    fail($sformatf("no progress: %0d requests open, %0d held", recs.size(), held.size()));
  endtask

  task automatic check_reports();
    for (int unsigned index = 0; index < NUM_ERR; index++) begin
      if (exp_err[index] != got_err[index]) begin
        fail($sformatf(
             "err bit %0d: %0d pulses, expected %0d", index, got_err[index], exp_err[index]));
      end
    end
    for (int unsigned index = 0; index < NUM_STAT; index++) begin
      if (exp_stat[index] != got_stat[index]) begin
        fail($sformatf(
             "stat bit %0d: %0d pulses, expected %0d", index, got_stat[index], exp_stat[index]));
      end
    end
  endtask

  task automatic traffic_defaults();
    foreach (p_send[client]) p_send[client] = 40;
    p_outside = 5;
    p_burst = 20;
    p_fe_ready = 70;
    p_crsp_ready = 80;
    p_late = 0;
    p_lost = 0;
    max_latency = 60;
    p_due = 20;
    random_fifo = 1'b1;
    force_latency = 600;
  endtask

  // Directed: time-out of a write that lands late (or never)
  task automatic late_write(fe_kind_e kind);
    meta_creq_t req;
    line_addr_t line;
    logic [LINE_BITS-1:0] expected;
    int unsigned first_serial;
    int unsigned timeouts_before;
    timeouts_before = exp_err[ERR_META_TIMEOUT];
    gen_enable = 1'b0;
    p_due = 0;
    random_fifo = 1'b0;
    fifo_meta = '0;
    repeat (320) @(negedge clk);

    req = make_req(CLIENT_RCC, 1'b1);
    line = req.addr;
    req.op = META_WR;
    req.mask = '1;
    req.burst = BURST_NONE;
    req.data = {LINE_BITS / 8{8'd5}};
    first_serial = next_serial;
    force_kind.push_back(kind);
    force_latency = 1500;
    enqueue(CLIENT_RCC, req);
    while (!(recs.exists(first_serial) && recs[first_serial].state == REC_ISSUED)) @(negedge clk);

    // Wait for the time-out, then rewrite with T_H - 1 and later 20
    while (recs.exists(first_serial)) @(negedge clk);
    req.data = {LINE_BITS / 8{8'd241}};
    enqueue(CLIENT_RCC, req);
    req.data = {LINE_BITS / 8{8'd20}};
    enqueue(CLIENT_RCC, req);
    // Other clients keep working on other lines meanwhile
    req = make_req(CLIENT_INIT, 1'b1);
    enqueue(CLIENT_INIT, req);
    wait_quiet(6000);

    expected = {LINE_BITS / 8{8'd20}};
    // The low word carries the serial number
    if (read_line(line) [LINE_BITS-1:32] != expected[LINE_BITS-1:32]) begin
      fail($sformatf(
           "line holds %h after the late write, expected 20 in every byte", read_line(line) [39:32]
           ));
    end
    if (exp_err[ERR_META_TIMEOUT] != timeouts_before + 1) fail("expected exactly one time-out");
  endtask

  // Queued at a client or sent and not yet answered
  function automatic bit serial_open(int unsigned serial);
    if (recs.exists(serial)) return 1'b1;
    for (int unsigned client = 0; client < NC; client++) begin
      foreach (queue_serial[client][index]) if (queue_serial[client][index] == serial) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit late_held(int unsigned serial);
    foreach (held[index]) begin
      if (held[index].serial == serial && held[index].kind == FE_LATE) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Directed: while a timed-out write waits for its late answer, requests of
  // every client to other lines complete, and one more to its line waits
  task automatic zombie_lines();
    meta_creq_t  req;
    line_addr_t  line;
    int unsigned late_serial;
    int unsigned same_serial;
    int unsigned other_serials[$];
    int unsigned waited;
    gen_enable = 1'b0;
    p_due = 0;
    random_fifo = 1'b0;
    fifo_meta = '0;
    wait_quiet(4000);

    req = make_req(CLIENT_RCC, 1'b1);
    req.op = META_WR;
    line = req.addr;
    late_serial = next_serial;
    force_kind.push_back(FE_LATE);
    force_latency = 3000;
    enqueue(CLIENT_RCC, req);
    while (!(recs.exists(late_serial) && recs[late_serial].state == REC_ISSUED)) @(negedge clk);
    while (recs.exists(late_serial)) @(negedge clk);
    if (!late_held(late_serial)) fail("late write answered before its time-out was seen");

    for (int unsigned client = 0; client < NC; client++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        req = make_req(client, 1'b1);
        while (req.addr == line) req = make_req(client, 1'b1);
        other_serials.push_back(next_serial);
        enqueue(client, req);
      end
    end
    req = make_req(CLIENT_INIT, 1'b1);
    req.addr = line;
    same_serial = next_serial;
    enqueue(CLIENT_INIT, req);

    waited = 0;
    while (waited < 2000) begin
      bit open;
      open = 1'b0;
      foreach (other_serials[index]) if (serial_open(other_serials[index])) open = 1'b1;
      if (!open) break;
      @(negedge clk);
      waited++;
    end
    if (waited == 2000) fail("requests to other lines did not complete while a zombie waited");
    if (!late_held(late_serial)) fail("the late answer came before the other lines were done");
    if (recs.exists(same_serial) && recs[same_serial].state != REC_SENT) begin
      fail("a request reached the line of a zombie");
    end
    wait_quiet(8000);
    force_latency = 600;
  endtask

  // Directed: responses with tags nobody has outstanding
  task automatic unknown_tags();
    gen_enable = 1'b0;
    wait_quiet(4000);
    for (int unsigned count = 0; count < 6; count++) begin
      bogus_tag.push_back($urandom_range(META_TAGS - 1));
      repeat (5) @(negedge clk);
    end
    repeat (50) @(negedge clk);
  endtask

  // Directed: responses from before a block-only reset carry tags that are
  // reused after it
  task automatic reset_tag_reuse();
    meta_creq_t  req;
    int unsigned first_serial;
    gen_enable = 1'b0;
    p_due = 0;
    wait_quiet(4000);
    max_latency  = 0;
    first_serial = next_serial;
    for (int unsigned index = 0; index < 4; index++) begin
      req = make_req(CLIENT_RCC, 1'b1);
      req.op = META_RD;
      req.addr.col = col_t'(index);
      enqueue(CLIENT_RCC, req);
    end
    while (!(recs.exists(
        first_serial + 3
    ) && recs[first_serial+3].state == REC_ISSUED)) begin
      @(negedge clk);
    end
    // Hold the old responses back until after the reset
    foreach (held[index]) held[index].due = cycle + 40 + index;
    block_reset(3);
    for (int unsigned index = 0; index < 4; index++) begin
      req = make_req(CLIENT_RCC, 1'b1);
      req.op = META_RD;
      req.addr.col = col_t'(index + 4);
      enqueue(CLIENT_RCC, req);
    end
    max_latency = 20;
    wait_quiet(4000);
    if (issued_count < 8) fail("requests after the reset were not issued");
  endtask

  // Directed: a long due row holds only its own client
  task automatic due_hold();
    meta_creq_t req;
    longint unsigned key;
    int unsigned held_serial;
    gen_enable = 1'b0;
    p_due = 0;
    random_fifo = 1'b0;
    fifo_meta = '0;
    wait_quiet(4000);
    repeat (300 - (cycle % 300) + 2) @(negedge clk);
    req = make_req(CLIENT_RCC, 1'b1);
    key = row_key(req.addr.rank, req.addr.bg, req.addr.ba, req.addr.row);
    due_now[key] = 1'b1;
    due_since[key] = cycle;
    p_due = 0;
    held_serial = next_serial;
    enqueue(CLIENT_RCC, req);
    req = make_req(CLIENT_COPY, 1'b1);
    req.addr.row = 2;
    enqueue(CLIENT_COPY, req);
    repeat (200) @(negedge clk);
    if (!recs.exists(held_serial) || recs[held_serial].state != REC_SENT) begin
      fail("request to a due row left before the row was mitigated");
    end
    if (recs.size() != 1) fail("request of another client waited behind the due row");
    due_now[key] = 1'b0;
    wait_quiet(4000);
  endtask

  // Directed: a bank without room in the queue holds the row-opening requests
  // of every client but the cache, and only those to that bank
  task automatic room_hold();
    meta_creq_t  req;
    int unsigned held_serial;
    int unsigned cache_serial;
    int unsigned other_serial;
    gen_enable = 1'b0;
    p_due = 0;
    random_fifo = 1'b0;
    fifo_meta = '0;
    wait_quiet(4000);
    room = '1;
    room[0] = 1'b0;
    repeat (4) @(negedge clk);

    req = make_req(CLIENT_COPY, 1'b1);
    req.addr.rank = '0;
    req.addr.bg = '0;
    req.addr.ba = '0;
    req.addr.row = 2;
    held_serial = next_serial;
    enqueue(CLIENT_COPY, req);
    req = make_req(CLIENT_RCC, 1'b1);
    req.addr.rank = '0;
    req.addr.bg = '0;
    req.addr.ba = '0;
    cache_serial = next_serial;
    enqueue(CLIENT_RCC, req);
    req = make_req(CLIENT_WALK, 1'b1);
    req.addr.rank = '0;
    req.addr.bg = '0;
    req.addr.ba = 1'b1;
    other_serial = next_serial;
    enqueue(CLIENT_WALK, req);

    repeat (300) @(negedge clk);
    if (!recs.exists(held_serial) || recs[held_serial].state != REC_SENT) begin
      fail("row-opening request to a bank without room left");
    end
    if (recs.exists(cache_serial)) fail("request of the cache waited for room");
    if (recs.exists(other_serial)) fail("request to another bank waited for room");
    room[0] = 1'b1;
    wait_quiet(4000);
    if (recs.exists(held_serial)) fail("request held for room did not leave once room came back");
  endtask

  // Directed: fixed tracker FIFO level, long latency, one rank
  task automatic credits(int unsigned level);
    meta_creq_t req;
    gen_enable = 1'b0;
    p_due = 0;
    random_fifo = 1'b0;
    wait_quiet(4000);
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) fifo_meta[rank] = evt_cnt_t'(level);
    repeat (CREDIT_WINDOW + 2) @(negedge clk);
    max_open = '{default: 0};
    max_latency = 200;
    p_fe_ready = 100;
    for (int unsigned index = 0; index < 24; index++) begin
      req = make_req(CLIENT_COPY, 1'b1);
      req.addr.rank = '0;
      req.addr.row = row_t'(index / 4);
      req.addr.col = col_t'(index % 4);
      enqueue(CLIENT_COPY, req);
    end
    wait_quiet(20000);
    if (max_open[0] != META_CREDITS - level) begin
      fail($sformatf(
           "FIFO level %0d: at most %0d open requests, expected %0d",
           level,
           max_open[0],
           META_CREDITS - level
           ));
    end
    max_latency = 60;
    p_fe_ready  = 70;
  endtask

  // Directed: two requests to one line go out one at a time, in order
  task automatic same_line();
    meta_creq_t req;
    gen_enable = 1'b0;
    p_due = 0;
    wait_quiet(4000);
    max_latency = 100;
    req = make_req(CLIENT_RCC, 1'b1);
    for (int unsigned index = 0; index < 4; index++) begin
      req.op = index[0] ? META_RD : META_WR;
      enqueue(CLIENT_RCC, req);
      enqueue(CLIENT_INIT, req);
    end
    wait_quiet(4000);
    max_latency = 60;
  endtask

  task automatic run_random(int unsigned cycles);
    gen_enable = 1'b1;
    repeat (cycles) @(negedge clk);
    gen_enable = 1'b0;
    wait_quiet(20000);
  endtask

  initial begin
    test_name = `TB_STRING(`TB_TEST);
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    cycle = 0;
    errors = 0;
    next_serial = 1;
    gen_enable = 1'b0;
    traffic_defaults();
    foreach (bank_lock[bank]) bank_lock[bank] = -1;
    fe_startup = 1'b1;
    // A falling edge, whatever the random initial value
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    creq_valid = '0;
    creq = '0;
    crsp_ready = '0;
    meta_req_ready = 1'b0;
    meta_rsp_valid = 1'b0;
    fe_rsp_valid = 1'b0;
    meta_rsp = '0;
    meta_idle = 1'b0;
    due_hit = 1'b0;
    room = '1;
    fifo_meta = '0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.meta_timeout = 16'(TIMEOUT);
    cfg.table_base = row_t'(TABLE_BASE_DEFAULT);
    cfg.quar_base = row_t'(QUAR_BASE_DEFAULT);
`ifdef TB_LOW_BASE
    cfg.table_base = row_t'(TABLE_BASE_DEFAULT / 2);
    cfg.quar_base  = row_t'(TABLE_BASE_DEFAULT / 2 - 2 * QUAR_ROWS_PER_HALF);
`endif
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      for (int unsigned index = 0; index < 6; index++) begin
        due_rows.push_back('{rank: rank_t'(rank), bg: bg_t'(index % 2), ba: ba_t'(index / 2 % 2),
                           row: row_t'(cfg.table_base + RCT_ROW_OFFSET + index % 3)});
        due_rows.push_back('{rank: rank_t'(rank), bg: bg_t'(index % 2), ba: ba_t'(index / 2 % 2),
                           row: row_t'(cfg.table_base + index % 5)});
      end
    end
    repeat (4) @(negedge clk);
    meta_idle = 1'b1;
    rst_ni = 1'b1;

    case (test_name)
      "random": begin
        run_random(30000);
      end
      "errors": begin
        p_late = 2;
        p_lost = 1;
        run_random(30000);
        unknown_tags();
      end
      "late_write": begin
        late_write(FE_LATE);
        late_write(FE_LOST);
        zombie_lines();
        check_reports();
        run_random(3000);
      end
      "reset": begin
        p_late = 1;
        for (int unsigned round = 0; round < 6; round++) begin
          gen_enable = 1'b1;
          repeat (1500 + $urandom_range(1500)) @(negedge clk);
          block_reset(1 + $urandom_range(4));
          // A request in the first cycle after reset
          enqueue(CLIENT_RCC, make_req(CLIENT_RCC, 1'b1));
        end
        run_random(2000);
        reset_tag_reuse();
      end
      "room": begin
        room_hold();
      end
      "directed": begin
        due_hold();
        same_line();
        for (int unsigned level = 0; level < META_CREDITS; level++) credits(level);
        unknown_tags();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_quiet(20000);
    check_reports();
    $display("issued %0d answered %0d refused %0d timed out %0d", issued_count, answered_count,
             refused_count, timeout_count);
    if (issued_count == 0 || (test_name != "directed" && answered_count == 0)) begin
      fail("no traffic");
    end
    if (errors != 0) $fatal(1, "tb_rhm_meta %s: %0d errors", test_name, errors);
    $display("tb_rhm_meta %s seed %0d", test_name, seed);
    $display("PASS tb_rhm_meta");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_meta %s did not finish in %0d cycles", test_name, WATCHDOG_CYCLES);
  end

endmodule
