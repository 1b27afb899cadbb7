// No lost write during migration: rhm_quar and rhm_remap under free traffic,
// jobs, boundaries and metadata latency, with a shadow of one row's location
module rhm_fv_migration
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,

    // Host and front end
    input logic host_valid_i,
    input logic host_to_y_i,
    input logic host_write_i,
    input logic front_ready_i,

    // Jobs from dispatch
    input logic job_send_i,
    input logic job_to_y_i,
    input logic vref_ready_i,

    // Epoch boundaries
    input logic boundary_i,

    // Metadata port
    input logic copy_accept_i,
    input logic copy_answer_i,
    input logic walk_accept_i,
    input logic walk_answer_i
);

  localparam row_t QUAR_BASE = row_t'(QUAR_BASE_DEFAULT);
  localparam row_t TABLE_BASE = row_t'(TABLE_BASE_DEFAULT);
  localparam int unsigned STORE_ENTRIES = 2;

  // Two home rows. Their registers are neither reset nor changed, so the
  // solver picks them once for the whole trace.
  row_addr_t row_x_q;
  row_addr_t row_y_q;

  always_ff @(posedge clk_i) begin
    row_x_q <= row_x_q;
    row_y_q <= row_y_q;
  end

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  assign rst_ni = started_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (row_x_q.row < QUAR_BASE);
    assume (row_y_q.row < QUAR_BASE);
    assume (row_x_q != row_y_q);
  end

  // Configuration
  static_cfg_t cfg;
  quar_cfg_t   quar_cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.refs_per_epoch = '1;
    cfg.quar_base = QUAR_BASE;
    cfg.table_base = TABLE_BASE;
    quar_cfg = '0;
    quar_cfg.enable = 1'b1;
  end

  // Epoch. A boundary follows a REF of the rank, and REFs of one rank are
  // at least tRFC (over 100 cycles) apart, so a trace holds one boundary.
  logic boundary_q;
  logic boundary_seen_q;
  logic boundary;
  epoch_t epoch_q;
  epoch_info_t epoch;

  assign boundary = boundary_i && !boundary_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q      <= 1'b0;
      boundary_seen_q <= 1'b0;
      epoch_q         <= '0;
    end else begin
      boundary_q <= boundary;
      if (boundary) begin
        boundary_seen_q <= 1'b1;
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  always_comb begin
    epoch = '0;
    epoch.epoch = epoch_q;
    epoch.boundary = boundary_q;
  end

  // The release proof keeps the front end ready, which its depth needs
`ifdef RHM_FV_FRONT_READY
  always_comb begin
    assume (front_ready_i);
  end
`endif

  // Host requests
  logic host_ready;
  req_t host_req;
  row_addr_t host_row;

  assign host_row = host_to_y_i ? row_y_q : row_x_q;

  always_comb begin
    host_req = '0;
    host_req.rank = host_row.rank;
    host_req.bg = host_row.bg;
    host_req.ba = host_row.ba;
    host_req.row = host_row.row;
    host_req.tag = REQ_TAG_W'(!host_to_y_i);
    host_req.write = host_write_i;
  end

  // Jobs, one cycle after a take, at the home of X or Y. A job at a slot
  // could only move a row onward after a first move, which takes longer than
  // the proof's depth.
  logic job_take;
  logic job_ready;
  logic job_valid_q;
  mit_job_t job_q;
  mit_job_t job_next;
  row_addr_t job_row;

  assign job_row = job_to_y_i ? row_y_q : row_x_q;

  always_comb begin
    job_next = '0;
    job_next.kind = MIT_QUAR;
    job_next.bank = bank_t'({job_row.rank, job_row.bg, job_row.ba});
    job_next.row = job_row.row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
    end else if (job_take && job_send_i) begin
      job_valid_q <= 1'b1;
      job_q       <= job_next;
    end else if (job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  // Units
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
  logic out_valid;
  req_out_t out_req;
  logic copy_req_valid;
  logic copy_req_ready;
  meta_creq_t copy_req;
  logic copy_rsp_valid;
  meta_crsp_t copy_rsp;
  logic walk_req_valid;
  logic walk_req_ready;
  meta_creq_t walk_req;
  logic walk_rsp_valid;
  meta_crsp_t walk_rsp;
  logic vref_valid;
  mit_job_t vref;
  logic init_req_valid;
  meta_creq_t init_req;
  logic unused_ready;
  mit_job_t unused_job;
  loss_vec_t quar_loss;
  loss_vec_t remap_loss;
  err_vec_t quar_err;
  err_vec_t remap_err;
  stat_vec_t quar_stat;
  stat_vec_t remap_stat;
  logic copy_rsp_ready;
  logic init_rsp_ready;
  logic walk_rsp_ready;

  assign unused_job = '0;

  rhm_quar u_quar (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .quar_cfg_i       (quar_cfg),
      .epoch_i          (epoch),
      .ram_inject_i     ('0),
      .obs_valid_i      (1'b0),
      .obs_i            ('0),
      .job_valid_i      (job_valid_q),
      .job_ready_o      (job_ready),
      .job_take_o       (job_take),
      .job_i            (job_q),
      .mitq_vref_valid_i(1'b0),
      .mitq_vref_ready_o(unused_ready),
      .mitq_vref_i      (unused_job),
      .vref_valid_o     (vref_valid),
      .vref_ready_i     (vref_ready_i),
      .vref_o           (vref),
      .copy_req_valid_o (copy_req_valid),
      .copy_req_ready_i (copy_req_ready),
      .copy_req_o       (copy_req),
      .copy_rsp_valid_i (copy_rsp_valid),
      .copy_rsp_ready_o (copy_rsp_ready),
      .copy_rsp_i       (copy_rsp),
      .init_req_valid_o (init_req_valid),
      .init_req_ready_i (1'b0),
      .init_req_o       (init_req),
      .init_rsp_valid_i (1'b0),
      .init_rsp_ready_o (init_rsp_ready),
      .init_rsp_i       ('0),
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

  rhm_remap u_remap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .quar_cfg_i      (quar_cfg),
      .ram_inject_i    ('0),
      .req_valid_i     (host_valid_i),
      .req_ready_o     (host_ready),
      .req_i           (host_req),
      .req_valid_o     (out_valid),
      .req_ready_i     (front_ready_i),
      .req_o           (out_req),
      .walk_req_valid_o(walk_req_valid),
      .walk_req_ready_i(walk_req_ready),
      .walk_req_o      (walk_req),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_ready_o(walk_rsp_ready),
      .walk_rsp_i      (walk_rsp),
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

  // Metadata port: the copy client of rhm_quar and the walk client of rhm_remap
  logic copy_answer;
  meta_op_e copy_head_op;
  line_addr_t copy_head_addr;
  logic [META_CTAG_W-1:0] copy_head_ctag;
  logic [PTR_PER_LINE_W-1:0] copy_head_entry;
  logic [31:0] copy_head_value;
  logic copy_head_one_entry;
  logic walk_answer;
  meta_op_e walk_head_op;
  line_addr_t walk_head_addr;
  logic [META_CTAG_W-1:0] walk_head_ctag;
  logic [PTR_PER_LINE_W-1:0] walk_head_entry;
  logic [31:0] walk_head_value;
  logic walk_head_one_entry;

  rhm_fv_meta_client #(
      .DEPTH(2)
  ) u_copy_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (copy_req_valid),
      .req_ready_o     (copy_req_ready),
      .req_i           (copy_req),
      .accept_i        (copy_accept_i),
      .answer_i        (copy_answer_i && copy_rsp_ready),
      .rsp_valid_o     (copy_answer),
      .head_op_o       (copy_head_op),
      .head_addr_o     (copy_head_addr),
      .head_ctag_o     (copy_head_ctag),
      .head_entry_o    (copy_head_entry),
      .head_value_o    (copy_head_value),
      .head_one_entry_o(copy_head_one_entry)
  );

  rhm_fv_meta_client #(
      .DEPTH(2)
  ) u_walk_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (walk_req_valid),
      .req_ready_o     (walk_req_ready),
      .req_i           (walk_req),
      .accept_i        (walk_accept_i),
      .answer_i        (walk_answer_i && walk_rsp_ready),
      .rsp_valid_o     (walk_answer),
      .head_op_o       (walk_head_op),
      .head_addr_o     (walk_head_addr),
      .head_ctag_o     (walk_head_ctag),
      .head_entry_o    (walk_head_entry),
      .head_value_o    (walk_head_value),
      .head_one_entry_o(walk_head_one_entry)
  );

  // Pointer tables: the entries that are not zero, each a line and an entry
  // index. Both tables start empty, as a cold start leaves them.
  typedef struct packed {
    logic                      valid;
    line_addr_t                line;
    logic [PTR_PER_LINE_W-1:0] entry;
    logic [31:0]               value;
  } stored_t;

  stored_t [STORE_ENTRIES-1:0] store_q;

  function automatic logic [LINE_BITS-1:0] line_of(input stored_t [STORE_ENTRIES-1:0] store,
                                                   input line_addr_t line);
    logic [LINE_BITS-1:0] data;
    data = '0;
    for (int unsigned index = 0; index < STORE_ENTRIES; index++) begin
      for (int unsigned entry = 0; entry < PTR_PER_LINE; entry++) begin
        if (store[index].valid && store[index].line == line && store[index].entry == entry) begin
          data[entry*32+:32] = store[index].value;
        end
      end
    end
    return data;
  endfunction

  assign copy_rsp_valid = copy_answer;
  assign copy_rsp = '{
          ctag: copy_head_ctag,
          data: line_of(store_q, copy_head_addr),
          status: CRSP_OK
      };
  assign walk_rsp_valid = walk_answer;
  assign walk_rsp = '{
          ctag: walk_head_ctag,
          data: line_of(store_q, walk_head_addr),
          status: CRSP_OK
      };

  // A table write lands when it is answered
  logic table_write;
  logic store_hit;
  logic store_full;
  logic [STORE_ENTRIES-1:0] store_free;

  assign table_write = copy_answer && copy_head_op == META_WR && copy_head_addr.row >= TABLE_BASE;

  always_comb begin
    store_hit  = 1'b0;
    store_free = '0;
    for (int unsigned index = 0; index < STORE_ENTRIES; index++) begin
      store_hit |= store_q[index].valid && store_q[index].line == copy_head_addr &&
          store_q[index].entry == copy_head_entry;
      store_free[index] = !store_q[index].valid;
    end
    store_full = store_free == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
    end else if (table_write) begin
      for (int unsigned index = 0; index < STORE_ENTRIES; index++) begin
        if (store_q[index].valid && store_q[index].line == copy_head_addr &&
            store_q[index].entry == copy_head_entry) begin
          store_q[index].value <= copy_head_value;
          store_q[index].valid <= copy_head_value != '0;
        end else if (!store_hit && copy_head_value != '0 && store_free[index] &&
                     (store_free & ((STORE_ENTRIES'(1) << index) - 1'b1)) == '0) begin
          store_q[index] <= '{
              valid: 1'b1,
              line: copy_head_addr,
              entry: copy_head_entry,
              value: copy_head_value
          };
        end
      end
    end
  end

  // Traces that need more table entries than the store holds are left out
  always_comb begin
    if (rst_ni && table_write) begin
      assume (store_hit || copy_head_value == '0 || !store_full);
    end
  end

  // Shadow of X's location
  row_addr_t loc_q;
  logic lost_q;
  logic snap_q;
  logic copy_fire;
  row_addr_t copy_loc;
  logic out_fire;
  logic out_of_x;
  row_addr_t out_loc;

  assign copy_fire = copy_req_valid && copy_req_ready && copy_req.burst != BURST_NONE;
  assign copy_loc = '{
          rank: copy_req.addr.rank,
          bg: copy_req.addr.bg,
          ba: copy_req.addr.ba,
          row: copy_req.addr.row
      };
  assign out_fire = out_valid && front_ready_i;
  assign out_of_x = out_req.tag[0];
  assign out_loc = '{rank: out_req.rank, bg: out_req.bg, ba: out_req.ba, row: out_req.row};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_q  <= row_x_q;
      lost_q <= 1'b0;
      snap_q <= 1'b0;
    end else begin
      if (copy_fire && copy_req.op == META_RD) begin
        snap_q <= copy_loc == loc_q;
      end
      if (copy_fire && copy_req.op == META_WR) begin
        snap_q <= 1'b0;
        if (snap_q) begin
          loc_q <= copy_loc;
        end else if (copy_loc == loc_q) begin
          lost_q <= 1'b1;
        end
      end
      if (out_fire && out_of_x && out_req.write) begin
        loc_q  <= out_loc;
        snap_q <= 1'b0;
      end
    end
  end

  // Every request of X reaches its latest data
  always_comb begin
    if (rst_ni && out_fire && out_of_x) begin
      x_at_latest : assert (out_loc == loc_q && !lost_q && !out_req.error);
    end
  end

  // Reach: X leaves for a slot, and later for its home again
  logic moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
    end else if (out_fire && out_of_x && out_loc != row_x_q) begin
      moved_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      x_in_slot : cover (out_fire && out_of_x && out_loc != row_x_q);
      x_back_home : cover (moved_q && out_fire && out_of_x && out_loc == row_x_q);
    end
  end

  // The port model sees only pointer entries and whole-line copies
  always_comb begin
    if (rst_ni && table_write) begin
      table_write_one_entry : assert (copy_head_one_entry);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{host_ready, vref_valid, vref, init_req_valid, init_req, init_rsp_ready,
                            quar_loss, remap_loss, quar_err, remap_err, quar_stat, remap_stat,
                            walk_head_op, walk_head_entry, walk_head_value, walk_head_one_entry};

endmodule
