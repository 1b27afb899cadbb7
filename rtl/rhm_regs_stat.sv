// Statistics counters and hot-row event log of the register file
//
// Every statistic is a saturating 32-bit counter that counts in two halves,
// with flags that mark the top of the low half and of the whole counter, so
// no carry chain runs through all 32 bits. The event log is a FIFO read one
// entry per LOG_POP, and an event that finds it full is counted and dropped.
`include "rhm_assert.svh"

module rhm_regs_stat
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = 16,
    localparam int unsigned DATA_W = APB_DATA_W,
    localparam int unsigned LOG_CNT_W = $clog2(LOG_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Statistics
    input  stat_vec_t                            stat_i,
    input  stat_vec_t                            stat_clear_i,
    output logic      [NUM_STAT-1:0][DATA_W-1:0] stat_count_o,

    // Event log
    input  logic                     log_valid_i,
    input  log_evt_t                 log_i,
    input  logic                     log_pop_i,
    input  logic                     log_read_i,
    input  logic                     dropped_clear_i,
    output logic                     log_head_valid_o,
    output log_evt_t                 log_head_o,
    output logic     [LOG_CNT_W-1:0] log_level_o,
    output logic     [    ROW_W-1:0] log_row_o,
    output logic                     log_row_valid_o,
    output logic     [   DATA_W-1:0] log_dropped_o
);

  localparam int unsigned HALF_W = DATA_W / 2;

  typedef logic [DATA_W-1:0] word_t;

  // Statistics, saturating. A clear wins over an event in the same cycle.
  stat_vec_t stat_q;
  word_t [NUM_STAT-1:0] stat_count_q;
  stat_vec_t stat_low_full_q;
  stat_vec_t stat_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
      stat_count_q <= '0;
      stat_low_full_q <= '0;
      stat_full_q <= '0;
    end else begin
      stat_q <= stat_i;
      for (int unsigned index = 0; index < NUM_STAT; index++) begin
        if (stat_clear_i[index]) begin
          stat_count_q[index] <= '0;
          stat_low_full_q[index] <= 1'b0;
          stat_full_q[index] <= 1'b0;
        end else if (stat_q[index] && !stat_full_q[index]) begin
          stat_count_q[index][HALF_W-1:0] <= stat_count_q[index][HALF_W-1:0] + 1'b1;
          if (stat_low_full_q[index]) begin
            stat_count_q[index][DATA_W-1:HALF_W] <= stat_count_q[index][DATA_W-1:HALF_W] + 1'b1;
          end
          stat_low_full_q[index] <= stat_count_q[index][HALF_W-1:0] == {{(HALF_W - 1) {1'b1}}, 1'b0};
          stat_full_q[index] <= stat_count_q[index] == {{(DATA_W - 1) {1'b1}}, 1'b0};
        end
      end
    end
  end

  assign stat_count_o = stat_count_q;

  // Event log
  logic log_in_ready;
  logic log_push;
  logic log_drop;
  logic [ROW_W-1:0] log_row_q;
  logic log_row_valid_q;
  word_t log_dropped_q;
  logic dropped_low_full_q;
  logic dropped_full_q;

  assign log_push = log_valid_i && log_in_ready;
  assign log_drop = log_valid_i && !log_in_ready;

  rhm_fifo #(
      .WIDTH($bits(log_evt_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .in_valid_i (log_push),
      .in_ready_o (log_in_ready),
      .in_data_i  (log_i),
      .out_valid_o(log_head_valid_o),
      .out_ready_i(log_pop_i),
      .out_data_o (log_head_o),
      .count_o    (log_level_o)
  );

  // Row of the last entry read, and the drop counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_row_q <= '0;
      log_row_valid_q <= 1'b0;
      log_dropped_q <= '0;
      dropped_low_full_q <= 1'b0;
      dropped_full_q <= 1'b0;
    end else begin
      if (log_read_i) begin
        log_row_valid_q <= log_pop_i;
        log_row_q <= log_pop_i ? log_head_o.row : '0;
      end

      if (dropped_clear_i) begin
        log_dropped_q <= '0;
        dropped_low_full_q <= 1'b0;
        dropped_full_q <= 1'b0;
      end else if (log_drop && !dropped_full_q) begin
        log_dropped_q[HALF_W-1:0] <= log_dropped_q[HALF_W-1:0] + 1'b1;
        if (dropped_low_full_q) begin
          log_dropped_q[DATA_W-1:HALF_W] <= log_dropped_q[DATA_W-1:HALF_W] + 1'b1;
        end
        dropped_low_full_q <= log_dropped_q[HALF_W-1:0] == {{(HALF_W - 1) {1'b1}}, 1'b0};
        dropped_full_q <= log_dropped_q == {{(DATA_W - 1) {1'b1}}, 1'b0};
      end
    end
  end

  assign log_row_o = log_row_q;
  assign log_row_valid_o = log_row_valid_q;
  assign log_dropped_o = log_dropped_q;

  // Assertions
  for (genvar index = 0; index < NUM_STAT; index++) begin : g_stat_check
    `RHM_ASSERT(StatFullFlag, stat_full_q[index] == (stat_count_q[index] == '1))
    `RHM_ASSERT(StatLowFullFlag, stat_low_full_q[index] == (stat_count_q[index][HALF_W-1:0] == '1))
  end
  `RHM_ASSERT_IMPLY(LogPopValid, log_pop_i, log_head_valid_o)
  `RHM_ASSERT_IMPLY(LogPopIsRead, log_pop_i, log_read_i)
  `RHM_ASSERT(DroppedFullFlag, dropped_full_q == (log_dropped_q == '1))
  `RHM_ASSERT(DroppedLowFullFlag, dropped_low_full_q == (log_dropped_q[HALF_W-1:0] == '1))

endmodule
