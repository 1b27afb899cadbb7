// Rumba-RHM top level
//
// The observed command stream is registered once and fans out to the tracker
// (rhm_epoch, rhm_gct, rhm_rcc), the mitigation queue and victim refresh.
// Count events flow from the tracker to rhm_mitq, which dispatches jobs to
// rhm_vref and sends decrements back. rhm_meta is the only path to DRAM.
// The quarantine with remap and PRAC are build options; without the
// quarantine the request path is a register slice that flags reserved rows.
// Every register is reset from rhm_reset_release, two edges after rst_ni.
`include "rhm_assert.svh"

module rhm_top
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
  parameter bit QUAR_EN = HAS_QUAR,
  parameter bit PRAC_EN = HAS_PRAC
) (
  input logic clk_i,
  input logic rst_ni,

  // Request path
  input  logic     req_valid_i,
  output logic     req_ready_o,
  input  req_t     req_i,
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output req_out_t req_o,

  // Observed commands and throttle
  input  logic                 obs_valid_i,
  input  obs_t                 obs_i,
  output logic [NUM_BANKS-1:0] act_allow_o,
  output logic [NUM_BANKS-1:0] act_stop_o,

  // Injection
  output logic inj_valid_o,
  input  logic inj_ready_i,
  output inj_t inj_o,

  // Metadata port
  output logic      meta_req_valid_o,
  input  logic      meta_req_ready_i,
  output meta_req_t meta_req_o,
  input  logic      meta_rsp_valid_i,
  output logic      meta_rsp_ready_o,
  input  meta_rsp_t meta_rsp_i,
  input  logic      meta_idle_i,

  // APB4 and interrupt
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  input  logic [             2:0] pprot_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,
  output logic                    irq_o,

  // PRAC alert, asynchronous level
  input logic prac_alert_i
);

  // Reset release. Every register of the block, and the ready gating of the
  // register slices, takes rst_released_n, so no port sees rst_ni.
  logic rst_released_n;

  rhm_reset_release u_reset_release (
    .clk_i,
    .rst_ni,
    .rst_no(rst_released_n)
  );

  // Observed stream register
  logic obs_valid_q;
  obs_t obs_q;

  always_ff @(posedge clk_i or negedge rst_released_n) begin
    if (!rst_released_n) begin
      obs_valid_q <= 1'b0;
    end else begin
      obs_valid_q <= obs_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (obs_valid_i) begin
      obs_q <= obs_i;
    end
  end

  // Shared state
  epoch_info_t epoch;
  thr_t thr;
  static_cfg_t cfg;
  quar_cfg_t quar_cfg;
  prac_cfg_t prac_cfg;
  logic cold_boot_exit;
  ram_inject_t ram_inject;

  // Error, statistic and loss reports
  err_vec_t err_epoch;
  err_vec_t err_gct;
  err_vec_t err_rcc;
  err_vec_t err_meta;
  err_vec_t err_mitq;
  err_vec_t err_quar;
  err_vec_t err_prac;
  stat_vec_t stat_gct;
  stat_vec_t stat_rcc;
  stat_vec_t stat_meta;
  stat_vec_t stat_mitq;
  stat_vec_t stat_vref;
  stat_vec_t stat_epoch;
  stat_vec_t stat_quar;
  stat_vec_t stat_prac;
  loss_vec_t loss_gct;
  loss_vec_t loss_rcc;
  loss_vec_t loss_mitq;
  loss_vec_t loss_quar;
  err_vec_t err_all;
  stat_vec_t stat_all;
  loss_vec_t loss_all;
  logic cache_scrub;

  assign err_all = err_epoch | err_gct | err_rcc | err_meta | err_mitq | err_quar | err_prac;
  assign stat_all = stat_epoch | stat_gct | stat_rcc | stat_meta | stat_mitq | stat_vref |
      stat_quar | stat_prac;
  assign loss_all = loss_gct | loss_rcc | loss_mitq | loss_quar;

  // GCT to RCC
  logic [NUM_RANKS-1:0] rcc_op_valid;
  logic [NUM_RANKS-1:0] rcc_op_ready;
  rcc_op_t [NUM_RANKS-1:0] rcc_op;

  // Count events into the queue, per rank: table counters, then RCC
  logic [NUM_CNT_SRC-1:0] cnt_valid;
  logic [NUM_CNT_SRC-1:0] cnt_ready;
  cnt_evt_t [NUM_CNT_SRC-1:0] cnt;
  logic [NUM_RANKS-1:0] gct_cnt_valid;
  logic [NUM_RANKS-1:0] gct_cnt_ready;
  cnt_evt_t [NUM_RANKS-1:0] gct_cnt;
  logic [NUM_RANKS-1:0] rcc_cnt_valid;
  logic [NUM_RANKS-1:0] rcc_cnt_ready;
  cnt_evt_t [NUM_RANKS-1:0] rcc_cnt;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_cnt
    assign cnt_valid[2*rank+CNT_SRC_TABLE] = gct_cnt_valid[rank];
    assign cnt[2*rank+CNT_SRC_TABLE] = gct_cnt[rank];
    assign gct_cnt_ready[rank] = cnt_ready[2*rank+CNT_SRC_TABLE];
    assign cnt_valid[2*rank+CNT_SRC_RCC] = rcc_cnt_valid[rank];
    assign cnt[2*rank+CNT_SRC_RCC] = rcc_cnt[rank];
    assign rcc_cnt_ready[rank] = cnt_ready[2*rank+CNT_SRC_RCC];
  end

  // Decrements
  logic dec_rcc_valid;
  logic dec_rcc_ready;
  dec_t dec_rcc;
  logic dec_gct_valid;
  logic dec_gct_ready;
  dec_t dec_gct;

  // Credits and unresolved ACTs
  evt_cnt_t [NUM_RANKS-1:0] fifo_meta;
  evt_cnt_t [NUM_RANKS-1:0] fifo_inj;
  evt_cnt_t [NUM_RANKS-1:0] fifo_inj_exact;
  logic [NUM_RANKS-1:0] fifo_hold;
  unres_t [NUM_BANKS-1:0] unres_gct;
  unres_t [NUM_BANKS-1:0] unres_rcc;

  // Metadata clients
  logic [NUM_META_CLIENTS-1:0] creq_valid;
  logic [NUM_META_CLIENTS-1:0] creq_ready;
  meta_creq_t [NUM_META_CLIENTS-1:0] creq;
  logic [NUM_META_CLIENTS-1:0] crsp_valid;
  logic [NUM_META_CLIENTS-1:0] crsp_ready;
  meta_crsp_t [NUM_META_CLIENTS-1:0] crsp;

  // Due table-row query
  logic due_query_valid;
  row_addr_t due_query;
  logic due_hit;
  logic [NUM_BANKS-1:0] queue_room;

  // Jobs
  logic vref_job_valid;
  logic vref_job_ready;
  mit_job_t vref_job;
  logic vref_in_valid;
  logic vref_in_ready;
  mit_job_t vref_in;
  logic vref_done_valid;
  job_id_t vref_done_id;
  logic table_job_valid;
  logic table_job_ready;
  mit_job_t table_job;
  logic quar_job_valid;
  logic quar_job_ready;
  logic quar_job_take;
  mit_job_t quar_job;
  logic [NUM_BANKS-1:0] prac_hold;

  // Refresh-row injections of rhm_vref, merged with RFMs in PRAC builds
  logic vref_inj_valid;
  logic vref_inj_ready;
  inj_t vref_inj;

  logic [NUM_BANKS-1:0] mitq_act_allow;

  // Event log
  logic log_valid;
  log_evt_t log_evt;

  // Epoch and fail-safe
  rhm_epoch u_epoch (
    .clk_i,
    .rst_ni          (rst_released_n),
    .obs_valid_i     (obs_valid_q),
    .obs_i           (obs_q),
    .cfg_i           (cfg),
    .cold_boot_exit_i(cold_boot_exit),
    .loss_i          (loss_all),
    .cache_scrub_i   (cache_scrub),
    .epoch_o         (epoch),
    .err_o           (err_epoch),
    .stat_o          (stat_epoch)
  );

  // Group counters and table counters
  rhm_gct u_gct (
    .clk_i,
    .rst_ni       (rst_released_n),
    .obs_valid_i  (obs_valid_q),
    .obs_i        (obs_q),
    .epoch_i      (epoch),
    .thr_i        (thr),
    .cfg_i        (cfg),
    .rcc_valid_o  (rcc_op_valid),
    .rcc_ready_i  (rcc_op_ready),
    .rcc_op_o     (rcc_op),
    .cnt_valid_o  (gct_cnt_valid),
    .cnt_ready_i  (gct_cnt_ready),
    .cnt_o        (gct_cnt),
    .dec_valid_i  (dec_gct_valid),
    .dec_ready_o  (dec_gct_ready),
    .dec_i        (dec_gct),
    .fifo_meta_o  (fifo_meta),
    .fifo_inj_o   (fifo_inj),
    .fifo_inj_exact_o(fifo_inj_exact),
    .fifo_hold_o  (fifo_hold),
    .unres_o      (unres_gct),
    .ram_inject_i (ram_inject),
    .loss_o       (loss_gct),
    .err_o        (err_gct),
    .stat_o       (stat_gct)
  );

  // Row-count cache
  rhm_rcc u_rcc (
    .clk_i,
    .rst_ni          (rst_released_n),
    .epoch_i         (epoch),
    .thr_i           (thr),
    .cfg_i           (cfg),
    .op_valid_i      (rcc_op_valid),
    .op_ready_o      (rcc_op_ready),
    .op_i            (rcc_op),
    .cnt_valid_o     (rcc_cnt_valid),
    .cnt_ready_i     (rcc_cnt_ready),
    .cnt_o           (rcc_cnt),
    .dec_valid_i     (dec_rcc_valid),
    .dec_ready_o     (dec_rcc_ready),
    .dec_i           (dec_rcc),
    .meta_req_valid_o(creq_valid[CLIENT_RCC]),
    .meta_req_ready_i(creq_ready[CLIENT_RCC]),
    .meta_req_o      (creq[CLIENT_RCC]),
    .meta_rsp_valid_i(crsp_valid[CLIENT_RCC]),
    .meta_rsp_ready_o(crsp_ready[CLIENT_RCC]),
    .meta_rsp_i      (crsp[CLIENT_RCC]),
    .unres_o         (unres_rcc),
    .ram_inject_i    (ram_inject),
    .loss_o          (loss_rcc),
    .scrub_o         (cache_scrub),
    .err_o           (err_rcc),
    .stat_o          (stat_rcc)
  );

  // Metadata port
  rhm_meta u_meta (
    .clk_i,
    .rst_ni            (rst_released_n),
    .cfg_i             (cfg),
    .creq_valid_i      (creq_valid),
    .creq_ready_o      (creq_ready),
    .creq_i            (creq),
    .crsp_valid_o      (crsp_valid),
    .crsp_ready_i      (crsp_ready),
    .crsp_o            (crsp),
    .meta_req_valid_o,
    .meta_req_ready_i,
    .meta_req_o,
    .meta_rsp_valid_i,
    .meta_rsp_ready_o,
    .meta_rsp_i,
    .meta_idle_i,
    .fifo_meta_i       (fifo_meta),
    .due_query_valid_o (due_query_valid),
    .due_query_o       (due_query),
    .due_hit_i         (due_hit),
    .room_i            (queue_room),
    .err_o             (err_meta),
    .stat_o            (stat_meta)
  );

  // Mitigation queue and throttle
  rhm_mitq u_mitq (
    .clk_i,
    .rst_ni           (rst_released_n),
    .obs_valid_i      (obs_valid_q),
    .obs_i            (obs_q),
    .epoch_i          (epoch),
    .thr_i            (thr),
    .cnt_valid_i      (cnt_valid),
    .cnt_ready_o      (cnt_ready),
    .cnt_i            (cnt),
    .dec_rcc_valid_o  (dec_rcc_valid),
    .dec_rcc_ready_i  (dec_rcc_ready),
    .dec_rcc_o        (dec_rcc),
    .dec_gct_valid_o  (dec_gct_valid),
    .dec_gct_ready_i  (dec_gct_ready),
    .dec_gct_o        (dec_gct),
    .vref_job_valid_o (vref_job_valid),
    .vref_job_ready_i (vref_job_ready),
    .vref_job_o       (vref_job),
    .vref_done_valid_i(vref_done_valid),
    .vref_done_id_i   (vref_done_id),
    .table_job_valid_o(table_job_valid),
    .table_job_ready_i(table_job_ready),
    .table_job_o      (table_job),
    .quar_job_valid_o (quar_job_valid),
    .quar_job_ready_i (quar_job_ready),
    .quar_job_take_i  (quar_job_take),
    .quar_job_o       (quar_job),
    .unres_gct_i      (unres_gct),
    .unres_rcc_i      (unres_rcc),
    .fifo_hold_i      (fifo_hold),
    .prac_hold_i      (prac_hold),
    .act_allow_o      (mitq_act_allow),
    .room_o           (queue_room),
    .due_query_valid_i(due_query_valid),
    .due_query_i      (due_query),
    .due_hit_o        (due_hit),
    .log_valid_o      (log_valid),
    .log_o            (log_evt),
    .loss_o           (loss_mitq),
    .err_o            (err_mitq),
    .stat_o           (stat_mitq)
  );

  // Victim refresh. Jobs of table rows come straight from the queue, past the
  // quarantine, which never takes them.
  rhm_vref u_vref (
    .clk_i,
    .rst_ni      (rst_released_n),
    .obs_valid_i (obs_valid_q),
    .obs_i       (obs_q),
    .thr_i       (thr),
    .cfg_i       (cfg),
    .job_valid_i (vref_in_valid),
    .job_ready_o (vref_in_ready),
    .job_i       (vref_in),
    .table_job_valid_i(table_job_valid),
    .table_job_ready_o(table_job_ready),
    .table_job_i (table_job),
    .done_valid_o(vref_done_valid),
    .done_id_o   (vref_done_id),
    .inj_valid_o (vref_inj_valid),
    .inj_ready_i (vref_inj_ready),
    .inj_o       (vref_inj),
    .fifo_inj_i  (fifo_inj),
    .fifo_inj_exact_i(fifo_inj_exact),
    .stat_o      (stat_vref)
  );

  // Registers
  rhm_regs #(
    .QUAR_EN(QUAR_EN),
    .PRAC_EN(PRAC_EN)
  ) u_regs (
    .clk_i,
    .rst_ni      (rst_released_n),
    .psel_i,
    .penable_i,
    .pwrite_i,
    .paddr_i,
    .pwdata_i,
    .pstrb_i,
    .pprot_i,
    .pready_o,
    .prdata_o,
    .pslverr_o,
    .epoch_i         (epoch),
    .thr_o           (thr),
    .cfg_o           (cfg),
    .quar_cfg_o      (quar_cfg),
    .prac_cfg_o      (prac_cfg),
    .cold_boot_exit_o(cold_boot_exit),
    .ram_inject_o    (ram_inject),
    .err_i           (err_all),
    .stat_i          (stat_all),
    .log_valid_i     (log_valid),
    .log_i           (log_evt),
    .irq_o
  );

  // Quarantine and remap: rhm_mitq's victim-refresh jobs pass through rhm_quar,
  // which retires its own jobs through rhm_vref
  if (QUAR_EN) begin : g_quar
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
    loss_vec_t loss_remap;
    loss_vec_t loss_engine;
    err_vec_t err_remap;
    err_vec_t err_engine;
    stat_vec_t stat_remap;
    stat_vec_t stat_engine;

    rhm_remap u_remap (
      .clk_i,
      .rst_ni          (rst_released_n),
      .cfg_i           (cfg),
      .quar_cfg_i      (quar_cfg),
      .ram_inject_i    (ram_inject),
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .req_valid_o,
      .req_ready_i,
      .req_o,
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
      .loss_o          (loss_remap),
      .err_o           (err_remap),
      .stat_o          (stat_remap),
      .rpt_lost_i      (rpt_lost)
    );

    rhm_quar u_quar (
      .clk_i,
      .rst_ni           (rst_released_n),
      .cfg_i            (cfg),
      .quar_cfg_i       (quar_cfg),
      .epoch_i          (epoch),
      .ram_inject_i     (ram_inject),
      .obs_valid_i      (obs_valid_q),
      .obs_i            (obs_q),
      .job_valid_i      (quar_job_valid),
      .job_ready_o      (quar_job_ready),
      .job_take_o       (quar_job_take),
      .job_i            (quar_job),
      .mitq_vref_valid_i(vref_job_valid),
      .mitq_vref_ready_o(vref_job_ready),
      .mitq_vref_i      (vref_job),
      .vref_valid_o     (vref_in_valid),
      .vref_ready_i     (vref_in_ready),
      .vref_o           (vref_in),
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
      .loss_o           (loss_engine),
      .err_o            (err_engine),
      .stat_o           (stat_engine)
    );

    assign loss_quar = loss_remap | loss_engine;
    assign err_quar = err_remap | err_engine;
    assign stat_quar = stat_remap | stat_engine;

  // Without the quarantine the request path only flags reserved rows
  end else begin : g_slice
    logic req_reserved;
    req_out_t req_flagged;

    // One extra bit, because the table groups may end at the last row of the bank
    logic [ROW_W:0] table_end;

    assign table_end = {1'b0, cfg.table_base} + (ROW_W + 1)'(TABLE_ROWS);
    assign req_reserved = (req_i.row >= cfg.table_base) && ({1'b0, req_i.row} < table_end);

    always_comb begin
      req_flagged = '{
          rank: req_i.rank,
          bg: req_i.bg,
          ba: req_i.ba,
          row: req_i.row,
          col: req_i.col,
          tag: req_i.tag,
          write: req_i.write,
          error: req_reserved
      };
    end

    rhm_reg_slice #(
      .WIDTH($bits(req_out_t))
    ) u_req_slice (
      .clk_i,
      .rst_ni     (rst_released_n),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_flagged),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (req_o)
    );

    assign creq_valid[CLIENT_WALK] = 1'b0;
    assign creq_valid[CLIENT_COPY] = 1'b0;
    assign creq_valid[CLIENT_INIT] = 1'b0;
    assign creq[CLIENT_WALK] = '0;
    assign creq[CLIENT_COPY] = '0;
    assign creq[CLIENT_INIT] = '0;
    assign crsp_ready[CLIENT_WALK] = 1'b1;
    assign crsp_ready[CLIENT_COPY] = 1'b1;
    assign crsp_ready[CLIENT_INIT] = 1'b1;
    assign quar_job_ready = 1'b1;
    assign quar_job_take = 1'b0;
    assign vref_in_valid = vref_job_valid;
    assign vref_job_ready = vref_in_ready;
    assign vref_in = vref_job;
    assign loss_quar = '0;
    assign err_quar = '0;
    assign stat_quar = '0;

    // Client channels and ports that this build leaves unused
    logic unused_quar;

    assign unused_quar = ^{
        quar_cfg,
        creq_ready[NUM_META_CLIENTS-1:1],
        crsp_valid[NUM_META_CLIENTS-1:1],
        crsp[NUM_META_CLIENTS-1:1],
        quar_job_valid,
        quar_job,
        quar_cfg
    };
  end

  // PRAC alert back-off and RFMs
  if (PRAC_EN) begin : g_prac
    rhm_prac u_prac (
      .clk_i,
      .rst_ni          (rst_released_n),
      .cfg_i           (cfg),
      .prac_cfg_i      (prac_cfg),
      .alert_i         (prac_alert_i),
      .obs_valid_i     (obs_valid_q),
      .obs_i           (obs_q),
      .vref_inj_valid_i(vref_inj_valid),
      .vref_inj_ready_o(vref_inj_ready),
      .vref_inj_i      (vref_inj),
      .inj_valid_o,
      .inj_ready_i,
      .inj_o,
      .act_stop_o,
      .prac_hold_o     (prac_hold),
      .err_o           (err_prac),
      .stat_o          (stat_prac)
    );
  end else begin : g_no_prac
    logic unused_prac;

    assign inj_valid_o = vref_inj_valid;
    assign vref_inj_ready = inj_ready_i;
    assign inj_o = vref_inj;
    assign prac_hold = '0;
    assign act_stop_o = '0;
    assign err_prac = '0;
    assign stat_prac = '0;
    assign unused_prac = ^{prac_alert_i, prac_cfg};
  end

  // Demand waits while the block is disabled
  assign act_allow_o = mitq_act_allow & {NUM_BANKS{cfg.enable}};

  // Top-level invariants
  `RHM_ASSERT_HANDSHAKE(req_in_hs, req_valid_i, req_ready_o, req_i)
  `RHM_ASSERT_HANDSHAKE(req_out_hs, req_valid_o, req_ready_i, req_o)
  `RHM_ASSERT_HANDSHAKE(inj_hs, inj_valid_o, inj_ready_i, inj_o)
  `RHM_ASSERT_HANDSHAKE(meta_req_hs, meta_req_valid_o, meta_req_ready_i, meta_req_o)
  `RHM_ASSERT_IMPLY(obs_stages, obs_valid_q, $past(obs_valid_i, OBS_STAGES))
  `RHM_ASSERT_KNOWN(act_allow_known, act_allow_o)
  `RHM_ASSERT_KNOWN(meta_req_valid_known, meta_req_valid_o)
  `RHM_ASSERT_KNOWN(inj_valid_known, inj_valid_o)

endmodule
