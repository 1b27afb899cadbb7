// Flop-based valid/ready FIFO
//
// Entries sit in a circular buffer of flops. The ready, valid and count
// outputs come straight from flops and the head word from the buffer, so no
// output depends on an input in the same cycle. in_ready_o is low in reset and
// rises at the first clock edge after it. flush_i empties the FIFO at the clock
// edge and also discards a word pushed in that cycle. With HEAD_REG set, the
// head word also comes from a flop of its own, for a user that takes it into
// a long path.
`include "rhm_assert.svh"

module rhm_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    parameter  bit          HEAD_REG = 1'b0,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_d, write_ptr_q;
  logic [PTR_W-1:0] read_ptr_d, read_ptr_q;
  logic [COUNT_W-1:0] count_d, count_q;
  logic in_ready_d, in_ready_q;
  logic out_valid_d, out_valid_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_q && out_ready_i;

  // Pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      count_d     = '0;
    end

    in_ready_d  = count_d != FULL_COUNT;
    out_valid_d = count_d != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
      in_ready_q  <= in_ready_d;
      out_valid_q <= out_valid_d;
    end
  end

  // Payload, not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // Head word. The register is loaded with the word at the read pointer after
  // the edge, so it equals storage_q[read_ptr_q] while the FIFO holds a word
  // (after a reset it is stale until the first push). The late pop only
  // picks between the word at the pointer and the one after it, and a word
  // pushed into the slot that becomes the head is taken from the input.
  if (HEAD_REG) begin : g_head_reg
    logic [PTR_W-1:0] read_next_ptr;
    logic [WIDTH-1:0] stay_word;
    logic [WIDTH-1:0] next_word;
    logic [WIDTH-1:0] head_d, head_q;

    assign read_next_ptr = (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
    assign stay_word = (push && write_ptr_q == read_ptr_q) ? in_data_i : head_q;
    assign next_word = (push && write_ptr_q == read_next_ptr) ? in_data_i :
        storage_q[read_next_ptr];

    always_comb begin
      head_d = pop ? next_word : stay_word;
      if (flush_i) begin
        head_d = (push && write_ptr_q == '0) ? in_data_i : storage_q[0];
      end
    end

    always_ff @(posedge clk_i) begin
      head_q <= head_d;
    end

    assign out_data_o = head_q;

    `RHM_ASSERT_IMPLY(HeadMatches, out_valid_q, head_q == storage_q[read_ptr_q])
  end else begin : g_head_mux
    assign out_data_o = storage_q[read_ptr_q];
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign count_o     = count_q;

  // Parameters
  `RHM_ASSERT_INIT(WidthCheck, WIDTH >= 1)
  `RHM_ASSERT_INIT(DepthCheck, DEPTH >= 1)

  // Occupancy
  `RHM_ASSERT_IMPLY(NoPushWhenFull, push, count_q < FULL_COUNT)
  `RHM_ASSERT_IMPLY(NoPopWhenEmpty, pop, count_q != '0)
  if (FULL_COUNT != '1) begin : gen_count_range
    `RHM_ASSERT(CountRange, count_q <= FULL_COUNT)
  end
  `RHM_ASSERT(ValidMatchesCount, out_valid_q == (count_q != '0))
  `RHM_ASSERT_IMPLY(ReadyOnlyWithRoom, in_ready_q, count_q != FULL_COUNT)

  // Handshakes, except across a flush
  `RHM_ASSERT(InHold, (in_valid_i && !in_ready_o && !flush_i) |=> in_valid_i)
  `RHM_ASSERT(InStable, (in_valid_i && !in_ready_o && !flush_i) |=> $stable(in_data_i))
  `RHM_ASSERT(OutHold, (out_valid_o && !out_ready_i && !flush_i) |=> out_valid_o)
  `RHM_ASSERT(OutStable, (out_valid_o && !out_ready_i && !flush_i) |=> $stable(out_data_o))
  `RHM_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `RHM_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `RHM_ASSERT_KNOWN(FlushKnown, flush_i)
  `RHM_ASSERT_IMPLY(InDataKnown, push, !$isunknown(in_data_i))

endmodule
