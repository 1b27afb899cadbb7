// Top-level testbench: the block between the scheduler, front end and device
// models, with one test sequence chosen by +test=NAME (default top_uniform)

module rhm_tb
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
  import rhm_tb_regs_pkg::*;
  import rhm_model_dpi::*;
;

  function automatic string test_from_plusargs();
    string name = "top_uniform";
    void'($value$plusargs("test=%s", name));
    return name;
  endfunction

  string TEST = test_from_plusargs();

  localparam bit QUAR_EN = HAS_QUAR;
  localparam bit PRAC_EN = HAS_PRAC;

  logic clk = 1'b0;
  // Power-on reset falls at time 0, so that every asynchronously reset flop
  // sees an edge before the first clock
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  // The block's own reset, asserted with rst_n and released
  // RESET_RELEASE_EDGES edges after it. The checkers and the reference model
  // leave reset with it.
  logic [RESET_RELEASE_EDGES-1:0] release_q;
  logic block_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= '0;
    else release_q <= {release_q[RESET_RELEASE_EDGES-2:0], 1'b1};
  end

  assign block_rst_n = release_q[RESET_RELEASE_EDGES-1];

  logic req_valid;
  logic req_ready;
  req_t req;
  logic out_valid;
  logic out_ready;
  req_out_t out;
  logic obs_valid;
  obs_t obs;
  logic [NUM_BANKS-1:0] act_allow;
  logic [NUM_BANKS-1:0] act_stop;
  logic inj_valid;
  logic inj_ready;
  inj_t inj;
  logic meta_req_valid;
  logic meta_req_ready;
  meta_req_t meta_req;
  logic meta_rsp_valid;
  logic meta_rsp_ready;
  meta_rsp_t meta_rsp;
  logic meta_idle;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;
  logic prac_alert;

  always #1 clk = ~clk;

  // APB request signals from the master, or from a test that drives its own
  // back-to-back transfers with any strobes while apb_own is high. Such a
  // test holds the master's bus semaphore meanwhile.
  logic apb_own = 1'b0;
  logic own_psel = 1'b0;
  logic own_penable = 1'b0;
  logic own_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] own_paddr = '0;
  logic [APB_DATA_W-1:0] own_pwdata = '0;
  logic [APB_DATA_W/8-1:0] own_pstrb = '0;
  logic [2:0] own_pprot = '0;
  logic master_psel;
  logic master_penable;
  logic master_pwrite;
  logic [APB_ADDR_W-1:0] master_paddr;
  logic [APB_DATA_W-1:0] master_pwdata;
  logic [APB_DATA_W/8-1:0] master_pstrb;
  logic [2:0] master_pprot;
  assign psel = apb_own ? own_psel : master_psel;
  assign penable = apb_own ? own_penable : master_penable;
  assign pwrite = apb_own ? own_pwrite : master_pwrite;
  assign paddr = apb_own ? own_paddr : master_paddr;
  assign pwdata = apb_own ? own_pwdata : master_pwdata;
  assign pstrb = apb_own ? own_pstrb : master_pstrb;
  assign pprot = apb_own ? own_pprot : master_pprot;

  always @(posedge clk) cycle <= cycle + 1;

  rhm_top #(
    .QUAR_EN(QUAR_EN),
    .PRAC_EN(PRAC_EN)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid),
    .req_ready_o     (req_ready),
    .req_i           (req),
    .req_valid_o     (out_valid),
    .req_ready_i     (out_ready),
    .req_o           (out),
    .obs_valid_i     (obs_valid),
    .obs_i           (obs),
    .act_allow_o     (act_allow),
    .act_stop_o      (act_stop),
    .inj_valid_o     (inj_valid),
    .inj_ready_i     (inj_ready),
    .inj_o           (inj),
    .meta_req_valid_o(meta_req_valid),
    .meta_req_ready_i(meta_req_ready),
    .meta_req_o      (meta_req),
    .meta_rsp_valid_i(meta_rsp_valid),
    .meta_rsp_ready_o(meta_rsp_ready),
    .meta_rsp_i      (meta_rsp),
    .meta_idle_i     (meta_idle),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .pready_o        (pready),
    .prdata_o        (prdata),
    .pslverr_o       (pslverr),
    .irq_o           (irq),
    .prac_alert_i    (prac_alert)
  );

  rhm_tb_host u_host (
    .clk_i      (clk),
    .req_valid_o(req_valid),
    .req_ready_i(req_ready),
    .req_o      (req)
  );

  rhm_tb_reqsb #(
    .QUAR_EN(QUAR_EN)
  ) u_reqsb (
    .clk_i      (clk),
    .rst_ni     (block_rst_n),
    .req_valid_i(req_valid),
    .req_ready_i(req_ready),
    .req_i      (req),
    .out_valid_i(out_valid),
    .out_ready_i(out_ready),
    .out_i      (out)
  );

  rhm_tb_sched u_sched (
    .clk_i      (clk),
    .req_valid_i(out_valid),
    .req_ready_o(out_ready),
    .req_i      (out),
    .act_allow_i(act_allow),
    .act_stop_i (act_stop),
    .inj_valid_i(inj_valid),
    .inj_ready_o(inj_ready),
    .inj_i      (inj),
    .obs_valid_o(obs_valid),
    .obs_o      (obs)
  );

  rhm_tb_meta u_meta (
    .clk_i           (clk),
    .dut_rst_ni      (block_rst_n),
    .meta_req_valid_i(meta_req_valid),
    .meta_req_ready_o(meta_req_ready),
    .meta_req_i      (meta_req),
    .meta_rsp_valid_o(meta_rsp_valid),
    .meta_rsp_ready_i(meta_rsp_ready),
    .meta_rsp_o      (meta_rsp),
    .meta_idle_o     (meta_idle)
  );

  rhm_tb_device u_device (
    .clk_i      (clk),
    .rst_ni     (block_rst_n),
    .obs_valid_i(obs_valid),
    .obs_i      (obs),
    .act_allow_i(act_allow),
    .act_stop_i (act_stop),
    .inj_valid_i(inj_valid),
    .inj_ready_i(inj_ready),
    .inj_i      (inj),
    .log_valid_i(u_dut.log_valid),
    .log_i      (u_dut.log_evt)
  );

  rhm_tb_apb u_apb (
    .clk_i    (clk),
    .psel_o   (master_psel),
    .penable_o(master_penable),
    .pwrite_o (master_pwrite),
    .paddr_o  (master_paddr),
    .pwdata_o (master_pwdata),
    .pstrb_o  (master_pstrb),
    .pprot_o  (master_pprot),
    .pready_i (pready),
    .prdata_i (prdata),
    .pslverr_i(pslverr)
  );

  assign prac_alert = u_device.alert_pin;

  rhm_tb_cover u_cover (
    .clk_i           (clk),
    .rst_ni          (block_rst_n),
    .req_valid_i     (req_valid),
    .req_ready_i     (req_ready),
    .out_valid_i     (out_valid),
    .out_ready_i     (out_ready),
    .out_i           (out),
    .obs_valid_i     (obs_valid),
    .obs_i           (obs),
    .act_allow_i     (act_allow),
    .act_stop_i      (act_stop),
    .inj_valid_i     (inj_valid),
    .inj_ready_i     (inj_ready),
    .inj_i           (inj),
    .meta_rsp_valid_i(meta_rsp_valid),
    .meta_rsp_ready_i(meta_rsp_ready),
    .irq_i           (irq),
    .prac_alert_i    (prac_alert),
    .log_valid_i     (u_dut.log_valid),
    .log_i           (u_dut.log_evt)
  );

  rhm_tb_fault u_fault (
    .clk_i      (clk),
    .rst_ni     (block_rst_n),
    .obs_valid_i(obs_valid),
    .obs_i      (obs)
  );

  // Outputs in reset, checked at every edge until the block's release
  // Flops with an asynchronous reset are reset by the first edge in reset
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always @(posedge clk) begin
    if (reset_seen && !block_rst_n) begin
      if (req_ready || out_valid || inj_valid || meta_req_valid || meta_rsp_ready || pready ||
          pslverr || irq) begin
        fail("a valid, ready or response output is high in reset");
      end
      if (act_allow != '0 || act_stop != '0) fail("act_allow or act_stop high in reset");
    end
  end

  // act_stop_o only from a stopping PRAC mode, and RFMs only from a PRAC mode
  always @(posedge clk) begin
    if (reset_seen && block_rst_n && act_stop != '0 &&
        (!PRAC_EN || (prac_ctrl_in_block & (PRAC_ALERT_EN | PRAC_RAA_EN)) == 0)) begin
      fail_once("act_stop_off", $sformatf("act_stop_o %b with PRAC_CTRL modes %h in a build %s PRAC",
                                          act_stop, prac_ctrl_in_block, PRAC_EN ? "with" : "without"));
    end
    if (reset_seen && block_rst_n && inj_valid && inj.kind != INJ_REF_ROW &&
        (!PRAC_EN || prac_ctrl_in_block == 0)) begin
      fail_once("rfm_off", $sformatf("RFM injected with PRAC_CTRL modes %h in a build %s PRAC",
                                     prac_ctrl_in_block, PRAC_EN ? "with" : "without"));
    end
  end

  // Handshake rules on the block's outputs
  logic out_hold_q;
  logic inj_hold_q;
  logic meta_hold_q;
  req_out_t out_q;
  inj_t inj_q;
  meta_req_t meta_req_q;
  always @(posedge clk) begin
    if (reset_seen && block_rst_n) begin
      if (out_hold_q && (!out_valid || out != out_q)) fail("req_o dropped or changed before ready");
      if (inj_hold_q && (!inj_valid || inj != inj_q)) fail("inj_o dropped or changed before ready");
      if (meta_hold_q && (!meta_req_valid || meta_req != meta_req_q)) begin
        fail("meta_req_o dropped or changed before ready");
      end
    end
    out_hold_q <= block_rst_n && out_valid && !out_ready;
    inj_hold_q <= block_rst_n && inj_valid && !inj_ready;
    meta_hold_q <= block_rst_n && meta_req_valid && !meta_req_ready;
    out_q <= out;
    inj_q <= inj;
    meta_req_q <= meta_req;
  end

  // Watchdog
  longint unsigned watchdog_limit = 2_000_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      report_stall();
      $fatal(1, "%s: watchdog expired at cycle %0d", TEST, cycle);
    end
    if (errors > 2000) $fatal(1, "%s: too many errors", TEST);
  end

  `include "rhm_tb_env.svh"
  `include "rhm_tb_tests.svh"
  `include "rhm_tb_prac_tests.svh"
  `include "rhm_tb_ecc_tests.svh"
  `include "rhm_tb_hazard_tests.svh"
  `include "rhm_tb_cov_tests.svh"
  `include "rhm_tb_defect_tests.svh"
  `include "rhm_tb_config_tests.svh"
  `include "rhm_tb_storm_tests.svh"
  `include "rhm_tb_sched_tests.svh"
  `include "rhm_tb_limit_tests.svh"
  `include "rhm_tb_restructure_tests.svh"

  // Test selection. Each test file has a dispatch task that runs the sequence
  // of a name it knows and sets found, so a new file of tests adds its
  // include above and one call here.
  task automatic run_test();
    bit found;
    found = 1'b0;
    run_base_tests(TEST, found);
    if (!found) run_prac_tests(TEST, found);
    if (!found) run_ecc_tests(TEST, found);
    if (!found && is_cov_test(TEST)) begin
      run_cov_test();
      found = 1'b1;
    end
    if (!found) run_loss_tests(TEST, found);
    if (!found) run_defect_tests(TEST, found);
    if (!found) run_config_tests(TEST, found);
    if (!found) run_storm_tests(TEST, found);
    if (!found) run_sched_tests(TEST, found);
    if (!found) run_limit_tests(TEST, found);
    if (!found) run_restructure_tests(TEST, found);
    if (!found) $fatal(1, "%s: no test file has a test of this name", TEST);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    default_knobs();
    identity_swizzle();
    run_test();
    finish_test();
  end

endmodule
