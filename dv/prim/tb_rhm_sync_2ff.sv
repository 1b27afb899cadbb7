// rhm_sync_2ff with both reset values against a two-cycle delay model

module tb_rhm_sync_2ff;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;

  logic clk;
  logic rst_ni;
  logic level;
  logic [1:0] synced;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < 2; i++) begin : gen_dut
    rhm_sync_2ff #(
        .RESET_VALUE(1'(i))
    ) dut (
        .clk_i (clk),
        .rst_ni(rst_ni),
        .d_i   (level),
        .q_o   (synced[i])
    );
  end

  // Levels seen at the last two clock edges, or the reset value
  logic [1:0] stage_one;
  logic [1:0] stage_two;

  int unsigned seed;
  int unsigned toggles;
  int unsigned resets;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_sync_2ff still running after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic check_outputs();
    if (synced !== stage_two) begin
      $fatal(1, "q_o %b, expected %b", synced, stage_two);
    end
  endtask

  // Reset asserted between clock edges, away from the input change
  task automatic reset_dut(int unsigned cycles);
    rst_ni = 1'b0;
    resets++;
    stage_one = 2'b10;
    stage_two = 2'b10;
    #1;
    repeat (cycles) begin
      check_outputs();
      level = chance(50);
      @(negedge clk);
    end
    check_outputs();
    rst_ni = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);

    // Start with a falling reset edge whatever the random start state
    rst_ni = 1'b1;
    level  = 1'b0;
    #1;
    reset_dut(3);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // The input changes away from the clock edge, as an asynchronous level would
      if (chance(30)) begin
        level = !level;
        toggles++;
      end

      @(negedge clk);
      stage_two = stage_one;
      stage_one = {2{level}};
      check_outputs();

      if (chance(1)) begin
        reset_dut($urandom_range(1, 3));
      end
    end

    if (toggles < CYCLES / 5 || resets < 50) begin
      $fatal(1, "weak stimulus: %0d toggles, %0d resets", toggles, resets);
    end
    $display("tb_rhm_sync_2ff: %0d toggles, %0d resets", toggles, resets);
    $display("PASS tb_rhm_sync_2ff");
    $finish;
  end

endmodule
