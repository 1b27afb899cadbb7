// rhm_reg_slice against a two-entry queue model: random traffic, backpressure and reset

module tb_rhm_reg_slice;

  localparam int unsigned WIDTH = 24;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;

  logic clk;
  logic rst_ni;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rhm_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  logic [WIDTH-1:0] model[$];
  int unsigned seed;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned pushes;
  int unsigned pops;
  int unsigned resets;
  int unsigned full_cycles;
  int unsigned first_pushes;
  int unsigned streak;
  int unsigned longest_streak;
  int unsigned since_reset;
  bit in_held;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_reg_slice still running after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Outputs against the model, read between clock edges
  task automatic check_outputs();
    if (out_valid !== (model.size() != 0)) begin
      $fatal(1, "out_valid_o %b with %0d entries", out_valid, model.size());
    end
    if (in_ready !== (model.size() < ENTRIES)) begin
      $fatal(1, "in_ready_o %b with %0d entries", in_ready, model.size());
    end
    if (out_valid && out_data !== model[0]) begin
      $fatal(1, "out_data_o %h, expected %h", out_data, model[0]);
    end
  endtask

  // Reset in mid-traffic, asserted and released between clock edges
  task automatic reset_dut(int unsigned cycles);
    rst_ni = 1'b0;
    model.delete();
    resets++;
    #1;
    repeat (cycles) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        $fatal(1, "ports not idle in reset");
      end
      @(negedge clk);
    end
    if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
      $fatal(1, "ports not idle as reset ends");
    end
    rst_ni = 1'b1;
    since_reset = 0;

    // Offer a word as soon as reset ends; it must be taken at the first edge
    in_valid = 1'b1;
    in_data = WIDTH'($urandom);
    in_held = 1'b1;
    out_ready = chance(50);
    #1;
    if (in_ready !== 1'b1) begin
      $fatal(1, "in_ready_o low in the first cycle after reset");
    end
    model.push_back(in_data);
    pushes++;
    first_pushes++;
    in_held = 1'b0;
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

      // Model the edge to come
      push = in_valid && in_ready;
      pop = out_valid && out_ready;
      in_held = in_valid && !push;
      if (model.size() == ENTRIES) begin
        full_cycles++;
      end
      if (push && since_reset == 1) begin
        first_pushes++;
      end
      streak = (push && pop) ? streak + 1 : 0;
      if (streak > longest_streak) begin
        longest_streak = streak;
      end
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(in_data);
        pushes++;
      end
    end

    // Full throughput shows as a long run of cycles with a word in and a word out
    if (pushes < CYCLES / 4 || pops < CYCLES / 4 || resets < 3 || full_cycles == 0 ||
        first_pushes < 3 || longest_streak < 100) begin
      $fatal(1, "weak stimulus: %0d pushes, %0d pops, %0d resets, %0d full, %0d streak", pushes,
             pops, resets, full_cycles, longest_streak);
    end
    $display("tb_rhm_reg_slice: %0d pushes, %0d pops, %0d resets, longest streak %0d", pushes,
             pops, resets, longest_streak);
    $display("PASS tb_rhm_reg_slice");
    $finish;
  end

endmodule
