// rhm_fifo against a queue model: random traffic, backpressure, flush and reset,
// with the head word from the buffer and from its own register

module tb_rhm_fifo;

`ifdef TB_FIFO_DEPTH
  localparam int unsigned DEPTH = `TB_FIFO_DEPTH;
`else
  localparam int unsigned DEPTH = 4;
`endif
  localparam int unsigned WIDTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;

  logic clk;
  logic rst_ni;
  logic flush;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic reg_in_ready;
  logic reg_out_valid;
  logic [WIDTH-1:0] reg_out_data;
  logic [COUNT_W-1:0] reg_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rhm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Same traffic into the variant with a registered head
  rhm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .HEAD_REG(1'b1)
  ) dut_head_reg (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (reg_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(reg_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (reg_out_data),
      .count_o    (reg_count)
  );

  logic [WIDTH-1:0] model[$];
  int unsigned seed;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned pushes;
  int unsigned pops;
  int unsigned flushes;
  int unsigned resets;
  int unsigned full_cycles;
  int unsigned first_pushes;
  int unsigned since_reset;
  bit in_held;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_fifo still running after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Outputs against the model, read between clock edges
  task automatic check_outputs();
    if (count !== COUNT_W'(model.size())) begin
      $fatal(1, "count_o %0d, model holds %0d", count, model.size());
    end
    if (out_valid !== (model.size() != 0)) begin
      $fatal(1, "out_valid_o %b with %0d entries", out_valid, model.size());
    end
    if (in_ready !== (model.size() < DEPTH)) begin
      $fatal(1, "in_ready_o %b with %0d entries", in_ready, model.size());
    end
    if (out_valid && out_data !== model[0]) begin
      $fatal(1, "out_data_o %h, expected %h", out_data, model[0]);
    end
    if (reg_count !== count || reg_out_valid !== out_valid || reg_in_ready !== in_ready) begin
      $fatal(1, "registered head: count_o %0d, out_valid_o %b, in_ready_o %b", reg_count,
             reg_out_valid, reg_in_ready);
    end
    if (out_valid && reg_out_data !== model[0]) begin
      $fatal(1, "registered head: out_data_o %h, expected %h", reg_out_data, model[0]);
    end
  endtask

  // Reset in mid-traffic, asserted and released between clock edges
  task automatic reset_dut(int unsigned cycles);
    rst_ni = 1'b0;
    flush  = 1'b0;
    model.delete();
    resets++;
    #1;
    repeat (cycles) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0 || count !== '0) begin
        $fatal(1, "ports not idle in reset");
      end
      @(negedge clk);
    end
    if (in_ready !== 1'b0 || out_valid !== 1'b0 || count !== '0) begin
      $fatal(1, "ports not idle as reset ends");
    end
    rst_ni = 1'b1;
    since_reset = 0;

    // Offer a word as soon as reset ends
    in_valid = 1'b1;
    in_data = WIDTH'($urandom);
    in_held = 1'b1;
    out_ready = chance(50);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);

    // Start with a falling reset edge whatever the random start state
    rst_ni = 1'b1;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    valid_pct = 50;
    ready_pct = 50;
    #1;
    reset_dut(3);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      bit push;
      bit pop;

      @(negedge clk);
      since_reset++;
      check_outputs();

      if (cycle % PHASE_CYCLES == 0) begin
        valid_pct = chance(30) ? 100 : $urandom_range(10, 90);
        ready_pct = chance(30) ? 100 : $urandom_range(0, 90);
      end

      if (chance(1) && chance(20)) begin
        reset_dut($urandom_range(1, 3));
        continue;
      end

      // Next inputs, holding an offered word until it is taken
      if (!in_held) begin
        in_valid = chance(valid_pct);
        in_data  = WIDTH'($urandom);
      end
      out_ready = chance(ready_pct);
      flush = chance(1);

      // Model the edge to come
      push = in_valid && in_ready;
      pop = out_valid && out_ready;
      in_held = in_valid && !push;
      if (model.size() == DEPTH) begin
        full_cycles++;
      end
      if (push && since_reset == 1) begin
        first_pushes++;
      end
      if (flush) begin
        model.delete();
        flushes++;
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(in_data);
          pushes++;
        end
      end
    end

    if (pushes < CYCLES / 4 || pops < CYCLES / 4 || flushes == 0 || resets < 3 || full_cycles == 0 ||
        first_pushes < 3) begin
      $fatal(1, "weak stimulus: %0d pushes, %0d pops, %0d flushes, %0d resets, %0d full", pushes,
             pops, flushes, resets, full_cycles);
    end
    $display("tb_rhm_fifo: depth %0d, %0d pushes, %0d pops, %0d flushes, %0d resets", DEPTH,
             pushes, pops, flushes, resets);
    $display("PASS tb_rhm_fifo");
    $finish;
  end

endmodule
