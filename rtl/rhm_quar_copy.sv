// Row copy through the copy buffer
//
// A read copies one row into the 128-line buffer as one row burst, and the
// write that follows sends the buffer to another row as one row burst. The
// read reports done once its last line is sent, so the write can start while
// read data is still arriving, and both bursts share one run of 256 transfers
// and 64 ctags. Transfer n uses ctag n mod 64 and goes out only when transfer
// n - 64 has been answered, which also means that the line a write sends has
// been read. A line read bad goes to the new row with poison set, and a line
// that timed out or was refused, or a write acknowledged with an error, fails
// the copy once every transfer has been answered.
`include "rhm_assert.svh"

module rhm_quar_copy
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input rhm_ram_pkg::ram_err_inject_t ram_inject_i,

    // Command: read a row into the buffer, then write the buffer to a row
    input  logic      start_i,
    input  copy_op_e  op_i,
    input  row_addr_t row_i,
    output logic      done_o,
    output logic      failed_o,

    // Metadata client
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output meta_creq_t req_o,
    input  logic       rsp_valid_i,
    input  meta_crsp_t rsp_i
);

  localparam int unsigned CTAGS = 1 << META_CTAG_W;
  localparam int unsigned XFERS = 2 * LINES_PER_ROW;
  localparam int unsigned XFER_W = $clog2(XFERS);
  localparam int unsigned PHASE_W = XFER_W - META_CTAG_W;
  localparam int unsigned QUEUE_W = 2;

  typedef logic [META_CTAG_W-1:0] ctag_t;
  typedef logic [XFER_W:0] xfer_cnt_t;
  typedef logic [PHASE_W-1:0] phase_t;

  localparam xfer_cnt_t LAST_READ = xfer_cnt_t'(LINES_PER_ROW - 1);
  localparam xfer_cnt_t ALL_READS = xfer_cnt_t'(LINES_PER_ROW);
  localparam xfer_cnt_t ALL_XFERS = xfer_cnt_t'(XFERS);

  logic busy_q;
  logic writing_q;
  row_addr_t row_q;
  logic failed_q;
  xfer_cnt_t sent_q;
  xfer_cnt_t answered_q;
  logic [CTAGS-1:0] outstanding_q;
  phase_t [CTAGS-1:0] phase_q;
  logic [LINES_PER_ROW-1:0] filled_q;
  logic [LINES_PER_ROW-1:0] poison_q;

  // Buffer
  logic ram_re;
  col_t ram_raddr;
  line_t ram_rdata;
  logic ram_rcorr;
  logic ram_rerr;
  logic ram_we;
  col_t ram_waddr;
  line_t ram_wdata;

  rhm_ram_1r1w #(
      .WIDTH(LINE_BITS),
      .DEPTH(LINES_PER_ROW)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_i        (ram_re),
      .raddr_i     (ram_raddr),
      .rdata_o     (ram_rdata),
      .rcorr_o     (ram_rcorr),
      .rerr_o      (ram_rerr),
      .we_i        (ram_we),
      .waddr_i     (ram_waddr),
      .wdata_i     (ram_wdata),
      .err_inject_i(ram_inject_i)
  );

  logic unused_rcorr;
  assign unused_rcorr = ram_rcorr;

  // Response register. The phase of the ctag is looked up as the response is
  // registered, to keep the 64-way select off the buffer's write address and
  // the line flags. It cannot change in between, because the ctag stays
  // outstanding until the cycle after.
  logic rsp_valid_q;
  ctag_t rsp_ctag_q;
  crsp_status_e rsp_status_q;
  line_t rsp_data_q;
  phase_t rsp_phase_q;
  logic rsp_write;
  col_t rsp_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_ctag_q   <= '0;
      rsp_status_q <= CRSP_OK;
      rsp_phase_q  <= '0;
    end else begin
      rsp_valid_q <= rsp_valid_i && busy_q;
      if (rsp_valid_i) begin
        rsp_ctag_q   <= rsp_i.ctag;
        rsp_status_q <= rsp_i.status;
        rsp_phase_q  <= phase_q[rsp_i.ctag];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_data_q <= rsp_i.data;
    end
  end

  assign rsp_write = rsp_phase_q[PHASE_W-1];
  assign rsp_col = col_t'({rsp_phase_q, rsp_ctag_q});

  // Read data into the buffer
  assign ram_we = rsp_valid_q && !rsp_write;
  assign ram_waddr = rsp_col;
  assign ram_wdata = rsp_data_q;

  // Read-ahead queue of the write, filled as soon as each line is in
  typedef struct packed {
    col_t  col;
    line_t data;
    logic  poison;
  } queued_t;

  queued_t [QUEUE_W-1:0] queue_q;
  logic [1:0] queue_count_q;
  logic ram_pending_q;
  col_t ram_col_q;
  line_cnt_t fetched_q;
  logic queue_push;
  logic queue_pop;
  queued_t queue_in;

  assign ram_raddr = col_t'(fetched_q);
  assign ram_re = busy_q && fetched_q < line_cnt_t'(LINES_PER_ROW) && filled_q[ram_raddr] &&
      (queue_count_q + 2'(ram_pending_q) < 2'(QUEUE_W));
  assign queue_push = ram_pending_q;
  assign queue_in = '{col: ram_col_q, data: ram_rdata, poison: ram_rerr || poison_q[ram_col_q]};

  // Request of the next transfer
  col_t  issue_col;
  ctag_t issue_ctag;
  logic  issue_ready;
  logic  issue;

  assign issue_col = writing_q ? queue_q[0].col : col_t'(sent_q);
  assign issue_ctag = ctag_t'(sent_q);
  assign issue_ready = writing_q ? queue_count_q != '0 : sent_q < ALL_READS;
  assign req_valid_o = busy_q && issue_ready && !outstanding_q[issue_ctag];
  assign issue = req_valid_o && req_ready_i;
  assign queue_pop = issue && writing_q;

  always_comb begin
    req_o = '0;
    req_o.op = writing_q ? META_WR : META_RD;
    req_o.addr = '{
        rank: row_q.rank,
        bg: row_q.bg,
        ba: row_q.ba,
        row: row_q.row,
        col: issue_col
    };
    if (writing_q) begin
      req_o.data   = queue_q[0].data;
      req_o.mask   = '1;
      req_o.poison = queue_q[0].poison;
    end
    if (issue_col == '0) begin
      req_o.burst = BURST_FIRST;
    end else if (issue_col == col_t'(LINES_PER_ROW - 1)) begin
      req_o.burst = BURST_LAST;
    end else begin
      req_o.burst = BURST_NEXT;
    end
    req_o.ctag = issue_ctag;
  end

  // Transfer bookkeeping
  logic rsp_bad_read;
  logic rsp_failed;
  logic write_start;
  logic reads_sent;
  logic finish;

  assign rsp_bad_read = !rsp_write && !(rsp_status_q inside {CRSP_OK, CRSP_CORRECTED});
  assign rsp_failed = rsp_write ? !(rsp_status_q inside {CRSP_OK, CRSP_CORRECTED}) :
      (rsp_status_q inside {CRSP_TIMEOUT, CRSP_REFUSED});
  assign write_start = start_i && op_i == COPY_WRITE;
  assign reads_sent = issue && !writing_q && sent_q == LAST_READ;
  assign finish = busy_q && writing_q && answered_q == ALL_XFERS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      writing_q     <= 1'b0;
      row_q         <= '0;
      failed_q      <= 1'b0;
      sent_q        <= '0;
      answered_q    <= '0;
      outstanding_q <= '0;
      phase_q       <= '0;
      filled_q      <= '0;
      poison_q      <= '0;
      queue_count_q <= '0;
      ram_pending_q <= 1'b0;
      ram_col_q     <= '0;
      fetched_q     <= '0;
      done_o        <= 1'b0;
      failed_o      <= 1'b0;
    end else begin
      done_o   <= reads_sent || finish;
      failed_o <= finish && failed_q;
      if (finish) begin
        busy_q    <= 1'b0;
        writing_q <= 1'b0;
      end

      if (start_i && op_i == COPY_READ) begin
        busy_q     <= 1'b1;
        writing_q  <= 1'b0;
        row_q      <= row_i;
        failed_q   <= 1'b0;
        sent_q     <= '0;
        answered_q <= '0;
        filled_q   <= '0;
        poison_q   <= '0;
        fetched_q  <= '0;
      end else begin
        if (write_start) begin
          writing_q <= 1'b1;
          row_q     <= row_i;
        end
        if (issue) begin
          sent_q <= sent_q + 1'b1;
          outstanding_q[issue_ctag] <= 1'b1;
          phase_q[issue_ctag] <= phase_t'(sent_q >> META_CTAG_W);
        end
        if (rsp_valid_q) begin
          answered_q <= answered_q + 1'b1;
          outstanding_q[rsp_ctag_q] <= 1'b0;
          if (rsp_failed) begin
            failed_q <= 1'b1;
          end
          if (!rsp_write) begin
            filled_q[rsp_col] <= 1'b1;
          end
          if (rsp_bad_read) begin
            poison_q[rsp_col] <= 1'b1;
          end
        end
        if (ram_re) begin
          fetched_q <= fetched_q + 1'b1;
        end
      end

      ram_pending_q <= ram_re;
      ram_col_q     <= ram_raddr;
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  // Queue entries: the head leaves, the next moves up, a fetched line joins
  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      queue_q[0] <= queue_q[1];
    end
    if (queue_push) begin
      if (queue_count_q == 2'd0 || (queue_count_q == 2'd1 && queue_pop)) begin
        queue_q[0] <= queue_in;
      end else begin
        queue_q[1] <= queue_in;
      end
    end
  end

  `RHM_ASSERT_INIT(buffer_lines, LINES_PER_ROW == 2 * CTAGS)
  `RHM_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `RHM_ASSERT_KNOWN(req_valid_known, req_valid_o)
  `RHM_ASSERT_IMPLY(read_start_idle, start_i && op_i == COPY_READ, !busy_q)
  `RHM_ASSERT_IMPLY(write_after_reads, write_start, busy_q && !writing_q && sent_q == ALL_READS)
  `RHM_ASSERT_IMPLY(rsp_owned, rsp_valid_q, outstanding_q[rsp_ctag_q])
  `RHM_ASSERT_IMPLY(rsp_phase_current, rsp_valid_q, rsp_phase_q == phase_q[rsp_ctag_q])
  `RHM_ASSERT_IMPLY(write_line_read, queue_push, filled_q[ram_col_q])
  `RHM_ASSERT_IMPLY(write_in_order, queue_pop, xfer_cnt_t'(queue_q[0].col) + ALL_READS == sent_q)
  `RHM_ASSERT(queue_bound, queue_count_q <= 2'(QUEUE_W))

endmodule
