// rhm_quar and rhm_remap with rhm_meta, against a placement and data model
//
// +test=NAME picks the sequence and +seed=N the random stream.

`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST random
`endif

module tb_rhm_quar;
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned NC = NUM_META_CLIENTS;
  localparam int unsigned SLOTS = 2 * SLOTS_PER_HALF;
  localparam int unsigned META_TIMEOUT = 800;
  localparam int unsigned ADMIT_LAG = 12;
  localparam int unsigned HOST_TAGS = 1 << REQ_TAG_W;
  localparam int unsigned NUM_IDS = 1 << JOB_ID_W;
  localparam int unsigned RPT_LINES = SLOTS / NUM_BANKS / PTR_PER_LINE;
  localparam int unsigned FPT_LINES = FPT_DRAM_ROWS * LINES_PER_ROW;

  typedef enum int {
    MOVE_MIGRATE,
    MOVE_ONWARD,
    MOVE_RETURN
  } move_kind_e;

  typedef enum int {
    HALF_WAIT,
    HALF_FREE,
    HALF_USE,
    HALF_DRAIN,
    HALF_CLEAR,
    HALF_LOST
  } half_e;

  typedef enum int {
    FE_NORMAL,
    FE_LATE,
    FE_LOST
  } fe_kind_e;

  typedef enum int {
    BAD_UNCORR,
    BAD_POISONED,
    BAD_TIMEOUT
  } bad_kind_e;

  typedef struct {
    row_addr_t row;
    col_t col;
    logic write;
    int unsigned seq;
    longint unsigned accepted;
    bit reserved;
    bit seen;
    longint unsigned first_valid;
  } host_rec_t;

  typedef struct {
    meta_req_t req;
    longint unsigned due;
    fe_kind_e kind;
    rsp_status_e status;
  } held_t;

  typedef struct {
    req_out_t  req;
    row_addr_t home;
  } xfer_t;

  typedef struct {
    mit_job_t job;
    epoch_t epoch;
    bit moved;
    bit admit;
    bit refuse;
    bit holds;
    bit boundary_seen;
    bit taken;
    bit left;
    bit refused;
    int unsigned holds_at_take;
  } qjob_t;

  logic clk = 1'b0;
  logic rst_ni;
  static_cfg_t cfg;
  quar_cfg_t qcfg;
  epoch_info_t epoch;
  ram_inject_t ram_inject;
  logic obs_valid;
  obs_t obs;

  // Request path
  logic host_valid;
  logic host_ready;
  req_t host_req;
  logic out_valid;
  logic out_ready;
  req_out_t out_req;

  // Metadata clients
  logic [NC-1:0] creq_valid;
  logic [NC-1:0] creq_ready;
  meta_creq_t [NC-1:0] creq;
  logic [NC-1:0] crsp_valid;
  logic [NC-1:0] crsp_ready;
  meta_crsp_t [NC-1:0] crsp;

  // Front end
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
  err_vec_t meta_err;
  stat_vec_t meta_stat;

  // Between rhm_quar and rhm_remap
  logic open;
  logic hold_valid;
  row_addr_t hold_row;
  logic hold_empty;
  logic install_valid;
  logic install_ready;
  install_t install;
  logic clear_valid;
  logic clear_ready;
  logic clear_half;
  logic clear_done;
  logic repair_valid;
  logic repair_ready;
  ptr_repair_t repair;
  logic [1:0] rpt_lost;
  loss_vec_t remap_loss;
  err_vec_t remap_err;
  stat_vec_t remap_stat;
  loss_vec_t quar_loss;
  err_vec_t quar_err;
  stat_vec_t quar_stat;

  // Jobs
  logic job_valid;
  logic job_ready;
  logic job_take;
  mit_job_t job;
  logic job_pending;
  logic mitq_vref_valid;
  logic mitq_vref_ready;
  mit_job_t mitq_vref;
  logic vref_valid;
  logic vref_ready;
  mit_job_t vref;

  always #5 clk = ~clk;

  // Client wiring: the row-count cache stays idle
  assign creq_valid[CLIENT_RCC] = 1'b0;
  assign creq[CLIENT_RCC] = '0;
  assign crsp_ready[CLIENT_RCC] = 1'b1;

  // rhm_mitq routes a job to the quarantine only while both levels allow it
  assign job_valid = job_pending && job_take && job_ready && !epoch.failsafe;

  rhm_meta u_meta (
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
      .room_i           ('1),
      .err_o            (meta_err),
      .stat_o           (meta_stat)
  );

  rhm_remap u_remap (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .quar_cfg_i      (qcfg),
      .ram_inject_i    (ram_inject),
      .req_valid_i     (host_valid),
      .req_ready_o     (host_ready),
      .req_i           (host_req),
      .req_valid_o     (out_valid),
      .req_ready_i     (out_ready),
      .req_o           (out_req),
      .walk_req_valid_o(creq_valid[CLIENT_WALK]),
      .walk_req_ready_i(creq_ready[CLIENT_WALK]),
      .walk_req_o      (creq[CLIENT_WALK]),
      .walk_rsp_valid_i(crsp_valid[CLIENT_WALK]),
      .walk_rsp_ready_o(crsp_ready[CLIENT_WALK]),
      .walk_rsp_i      (crsp[CLIENT_WALK]),
      .open_i          (open),
      .hold_valid_i    (hold_valid),
      .hold_row_i      (hold_row),
      .hold_empty_o    (hold_empty),
      .install_valid_i (install_valid),
      .install_ready_o (install_ready),
      .install_i       (install),
      .clear_valid_i   (clear_valid),
      .clear_ready_o   (clear_ready),
      .clear_half_i    (clear_half),
      .clear_done_o    (clear_done),
      .repair_valid_o  (repair_valid),
      .repair_ready_i  (repair_ready),
      .repair_o        (repair),
      .loss_o          (remap_loss),
      .err_o           (remap_err),
      .stat_o          (remap_stat),
      .rpt_lost_i      (rpt_lost)
  );

  rhm_quar u_quar (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .quar_cfg_i       (qcfg),
      .epoch_i          (epoch),
      .ram_inject_i     (ram_inject),
      .obs_valid_i      (obs_valid),
      .obs_i            (obs),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_take_o       (job_take),
      .job_i            (job),
      .mitq_vref_valid_i(mitq_vref_valid),
      .mitq_vref_ready_o(mitq_vref_ready),
      .mitq_vref_i      (mitq_vref),
      .vref_valid_o     (vref_valid),
      .vref_ready_i     (vref_ready),
      .vref_o           (vref),
      .copy_req_valid_o (creq_valid[CLIENT_COPY]),
      .copy_req_ready_i (creq_ready[CLIENT_COPY]),
      .copy_req_o       (creq[CLIENT_COPY]),
      .copy_rsp_valid_i (crsp_valid[CLIENT_COPY]),
      .copy_rsp_ready_o (crsp_ready[CLIENT_COPY]),
      .copy_rsp_i       (crsp[CLIENT_COPY]),
      .init_req_valid_o (creq_valid[CLIENT_INIT]),
      .init_req_ready_i (creq_ready[CLIENT_INIT]),
      .init_req_o       (creq[CLIENT_INIT]),
      .init_rsp_valid_i (crsp_valid[CLIENT_INIT]),
      .init_rsp_ready_o (crsp_ready[CLIENT_INIT]),
      .init_rsp_i       (crsp[CLIENT_INIT]),
      .open_o           (open),
      .hold_valid_o     (hold_valid),
      .hold_row_o       (hold_row),
      .hold_empty_i     (hold_empty),
      .install_valid_o  (install_valid),
      .install_ready_i  (install_ready),
      .install_o        (install),
      .clear_valid_o    (clear_valid),
      .clear_ready_i    (clear_ready),
      .clear_half_o     (clear_half),
      .clear_done_i     (clear_done),
      .repair_valid_i   (repair_valid),
      .repair_ready_o   (repair_ready),
      .repair_i         (repair),
      .rpt_lost_o       (rpt_lost),
      .loss_o           (quar_loss),
      .err_o            (quar_err),
      .stat_o           (quar_stat)
  );

  // Knobs
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_cycles;
  int unsigned p_host;
  int unsigned p_hot;
  int unsigned p_reserved;
  int unsigned p_write;
  int unsigned p_out_ready;
  int unsigned p_perform;
  int unsigned p_fe_ready;
  int unsigned p_crsp_latency;
  int unsigned max_latency;
  int unsigned p_corrected;
  int unsigned p_late;
  int unsigned p_lost;
  int unsigned p_job;
  int unsigned p_job_home;
  int unsigned p_vref_ready;
  int unsigned p_pass_job;
  int unsigned max_host_outstanding;
  bit host_enable;
  bit job_enable;
  bit refs_enable;
  bit check_neg_latency;
  bit fe_block;
  bad_kind_e bad_kind;
  int unsigned failsafe_boundaries;

  // Reset at a chosen step of a move
  int reset_step;
  int unsigned reset_delay;
  int unsigned resets_left;
  longint unsigned reset_at;
  bit reset_armed;
  int unsigned resets_done;

  // Host and request path
  row_addr_t hot_rows[$];
  bit tag_busy[HOST_TAGS];
  host_rec_t host_recs[int unsigned];
  int unsigned row_next_seq[int];
  int unsigned row_out_seq[int];
  int unsigned host_outstanding;
  req_t host_queue[$];
  xfer_t fe_xfers[$];
  logic [LINE_BITS-1:0] shadow[longint];
  longint unsigned write_serial;
  int unsigned error_rows[int];
  int unsigned row_left[int];
  int unsigned host_accepted;
  int unsigned host_left;
  int unsigned host_reads_checked;
  int unsigned first_accept_done;
  bit ready_seen_low_in_clear;

  // DRAM and front end
  logic [LINE_BITS-1:0] mem[int];
  bit line_poison[int];
  bit line_bad[int];
  bit line_read_bad[int];
  held_t held[$];
  bit fe_rsp_valid;
  int unsigned meta_accepted;
  obs_t obs_queue[$];
  bit due_rows[int];

  // Client-side view of the copy and init clients
  meta_creq_t copy_sent[1<<META_CTAG_W];
  bit copy_busy[1<<META_CTAG_W];
  meta_creq_t init_sent[1<<META_CTAG_W];
  bit init_busy[1<<META_CTAG_W];
  meta_creq_t walk_sent[1<<META_CTAG_W];
  bit walk_busy[1<<META_CTAG_W];
  int unsigned warm_fpt_open;
  bit warm_rpt_started;
  int unsigned warm_rpt_writes;

  // Placement model
  int loc[int];
  int occ[int];
  int unsigned alloc_next[2];
  int unsigned alloc_skip[2];
  half_e half_state[2];
  int unsigned refs_epoch[NUM_RANKS];
  int unsigned ref_units[NUM_RANKS];
  int unsigned refs_done_hist[ADMIT_LAG];
  int unsigned ref_gap;
  int unsigned boundaries_left_failsafe;
  bit filters_empty;
  bit started;
  bit warm_start_running;
  int unsigned moves_done[3];
  int unsigned refusals;
  int unsigned clears_done;
  int unsigned abandoned;
  int unsigned repairs_seen;
  int unsigned repair_pulses;
  int unsigned repair_writes;
  bit repair_lines[int];
  int unsigned ptr_fatal_seen;
  int unsigned loss_ptr_seen;

  // Current move
  bit mv_active;
  move_kind_e mv_kind;
  row_addr_t mv_row;
  int mv_from_slot;
  row_addr_t mv_from;
  int mv_to_slot;
  row_addr_t mv_to;
  int mv_job;
  bit mv_to_known;
  bit mv_abandoned;
  bit mv_hold_empty;
  bit mv_vref_seen;
  bit mv_boundary_seen;
  bit mv_released;
  bit mv_installed;
  longint unsigned mv_install_cycle;
  int unsigned mv_rd_issued;
  int unsigned mv_wr_issued;
  int unsigned mv_wr_acked;
  int unsigned mv_rpt_acked;
  int unsigned mv_fpt_issued;
  int unsigned mv_fpt_acked;
  int unsigned mv_old_issued;
  int unsigned mv_old_acked;
  int unsigned mv_step;
  epoch_t mv_epoch;
  bit force_boundary;

  // Move cut by the last reset
  bit cut_valid;
  row_addr_t cut_row;
  row_addr_t cut_from;
  row_addr_t cut_to;
  int expect_cut_at;
  int cut_expect;
  bit due_after_reset;
  bit reset_no_wait;
  bit reset_busy;
  bit reset_now;
  bit skip_tables;
  bit half_skip;
  bit verbose;

  // Jobs
  qjob_t qjobs[int];
  int register_job = -1;
  int unsigned holds_started;
  mit_job_t pass_jobs[int];
  mit_job_t job_queue[$];
  int unsigned jobs_sent;
  int unsigned jobs_out;
  longint unsigned job_wait;
  int unsigned job_patience;
  int unsigned jobs_not_admitted;

  longint unsigned cycle;
  int unsigned errors;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    $error("[%0d] %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Address helpers
  function automatic int row_key(row_addr_t row);
    return int'(row);
  endfunction

  function automatic int line_key(line_addr_t line);
    return int'(line);
  endfunction

  function automatic line_addr_t line_of(row_addr_t row, col_t col);
    return line_addr_t'({row, col});
  endfunction

  function automatic row_addr_t row_of_line(line_addr_t line);
    return row_addr_t'(line[$bits(line_addr_t)-1:COL_W]);
  endfunction

  function automatic bank_t bank_of_row(row_addr_t row);
    return bank_t'(row[$bits(row_addr_t)-1:ROW_W]);
  endfunction

  function automatic row_addr_t make_row(bank_t bank, row_t row);
    return row_addr_t'({bank, row});
  endfunction

  function automatic int slot_of_location(row_addr_t row);
    int unsigned index;
    if (row.row < cfg.quar_base || row.row >= cfg.quar_base + SLOT_ROWS) return -1;
    index = (int'(row.row) - int'(cfg.quar_base)) * NUM_BANKS + int'(bank_of_row(row));
    return int'(index);
  endfunction

  function automatic bit reserved_row(row_t row);
    return (row >= cfg.quar_base && row < cfg.quar_base + SLOT_ROWS) ||
        (row >= cfg.table_base && row < cfg.table_base + TABLE_ROWS);
  endfunction

  function automatic bit table_row(row_t row);
    return row >= cfg.table_base && row < cfg.table_base + TABLE_ROWS;
  endfunction

  function automatic row_addr_t location_of(row_addr_t home);
    if (loc.exists(row_key(home))) return slot_location(slot_t'(loc[row_key(home)]), cfg.quar_base);
    return home;
  endfunction

  // Line contents before any write: a hash of the address, never zero
  function automatic logic [LINE_BITS-1:0] line_default(int key);
    logic [LINE_BITS-1:0] value;
    for (int unsigned word = 0; word < LINE_BITS / 32; word++) begin
      value[32*word+:32] = (32'(key) * 32'h9e37_79b1) ^ (32'(word) * 32'h85eb_ca77) ^ 32'h5a5a_0001;
    end
    return value;
  endfunction

  function automatic logic [LINE_BITS-1:0] read_line(int key);
    return mem.exists(key) ? mem[key] : line_default(key);
  endfunction

  function automatic longint shadow_key(row_addr_t home, col_t col);
    return (longint'(home) << COL_W) | longint'(col);
  endfunction

  function automatic logic [LINE_BITS-1:0] expected_data(row_addr_t home, col_t col);
    longint key;
    key = shadow_key(home, col);
    return shadow.exists(key) ? shadow[key] : line_default(line_key(line_of(home, col)));
  endfunction

  // Pointer-table decoding
  function automatic bit is_fpt_row(row_t row, output bit mirror, output int unsigned part);
    int unsigned offset;
    offset = int'(row) - int'(cfg.table_base);
    mirror = 1'b0;
    part   = 0;
    if (row < cfg.table_base) return 1'b0;
    if (offset >= FPT_ROW_OFFSET && offset < FPT_ROW_OFFSET + FPT_DRAM_ROWS) begin
      part = offset - FPT_ROW_OFFSET;
      return 1'b1;
    end
    if (offset >= FPT_MIRROR_ROW_OFFSET && offset < FPT_MIRROR_ROW_OFFSET + FPT_DRAM_ROWS) begin
      mirror = 1'b1;
      part   = offset - FPT_MIRROR_ROW_OFFSET;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_rpt_row(row_t row, output bit mirror);
    int unsigned offset;
    offset = int'(row) - int'(cfg.table_base);
    mirror = 1'b0;
    if (row < cfg.table_base) return 1'b0;
    if (offset == RPT_ROW_OFFSET) return 1'b1;
    if (offset == RPT_MIRROR_ROW_OFFSET) begin
      mirror = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Home row named by entry of an FPT line
  function automatic row_addr_t fpt_home(line_addr_t line, bit mirror, int unsigned part,
                                         int unsigned entry);
    bank_t bank;
    row_t  row;
    bank = bank_t'({line.rank, line.bg, line.ba});
    if (mirror) bank = partner_bank(bank);
    row = row_t'((part << PTR_PER_ROW_W) | (int'(line.col) << PTR_PER_LINE_W) | entry);
    return make_row(bank, row);
  endfunction

  function automatic int rpt_slot(line_addr_t line, bit mirror, int unsigned entry);
    bank_t bank;
    bank = bank_t'({line.rank, line.bg, line.ba});
    if (mirror) bank = partner_bank(bank);
    return (int'(line.col) << (BANK_W + PTR_PER_LINE_W)) | (entry << BANK_W) | int'(bank);
  endfunction

  // Table entries the model holds
  function automatic logic [31:0] model_fpt(row_addr_t home);
    fpt_entry_t entry;
    entry = '0;
    if (loc.exists(row_key(home))) begin
      entry.valid = 1'b1;
      entry.slot  = slot_t'(loc[row_key(home)]);
    end
    return entry;
  endfunction

  function automatic logic [31:0] model_rpt(int slot);
    rpt_entry_t entry;
    entry = '0;
    if (occ.exists(slot)) begin
      entry.valid = 1'b1;
      entry.home  = row_addr_t'(occ[slot]);
    end
    return entry;
  endfunction

  // Admission: REF units per rank, REFs done from the larger count, 4.5 moves per REF left
  function automatic int unsigned refs_done_now();
    int unsigned value;
    value = 0;
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      if (ref_units[rank] > value) value = ref_units[rank];
    end
    return value >> $clog2(BANKS_PER_GROUP);
  endfunction

  function automatic int unsigned budget(int unsigned done);
    int unsigned left;
    left = (done >= cfg.refs_per_epoch) ? 0 : int'(cfg.refs_per_epoch) - done;
    return cfg.fgr ? (left << 1) + (left >> 2) : (left << 2) + (left >> 1);
  endfunction

  function automatic int unsigned returns_owed();
    int unsigned count;
    count = 0;
    foreach (occ[slot]) begin
      if (half_state[slot/SLOTS_PER_HALF] == HALF_DRAIN) count++;
    end
    return count;
  endfunction

  function automatic bit admit_at(int unsigned done);
    int unsigned half;
    half = half_of_epoch(epoch.epoch);
    return alloc_next[half] + returns_owed() + 1 <= budget(done);
  endfunction

  // The test lags the REF count by a few cycles, so only agreement over the lag counts
  function automatic bit admit_sure();
    return admit_at(refs_done_now()) && admit_at(refs_done_hist[ADMIT_LAG-1]) && half_open() &&
        !epoch.failsafe && qcfg.enable;
  endfunction

  function automatic bit refuse_sure();
    return !admit_at(refs_done_now()) && !admit_at(refs_done_hist[ADMIT_LAG-1]);
  endfunction

  // Whether location P holds data, and the home row it holds
  function automatic bit holds_data(row_addr_t place, output row_addr_t home);
    int slot;
    slot = slot_of_location(place);
    home = place;
    if (slot >= 0) begin
      if (!occ.exists(slot)) return 1'b0;
      home = row_addr_t'(occ[slot]);
      return 1'b1;
    end
    if (reserved_row(place.row)) return 1'b0;
    return !loc.exists(row_key(place));
  endfunction

  function automatic int unsigned half_of_epoch(epoch_t value);
    return int'(value[0]);
  endfunction

  // The current half takes moves while free or in use and not full
  function automatic bit half_open();
    int unsigned half;
    half = half_of_epoch(epoch.epoch);
    return (half_state[half] == HALF_FREE || half_state[half] == HALF_USE) &&
        alloc_next[half] < SLOTS_PER_HALF && !half_skip;
  endfunction

  `include "tb_rhm_quar_checks.svh"
  `include "tb_rhm_quar_tests.svh"

endmodule
