// rhm_ram_1r1w against an array model: random reads and writes, collisions, and parity
// errors of either injection kind, injected with or ahead of a write

module tb_rhm_ram_1r1w;

`ifdef TB_RAM_WIDTH
  localparam int unsigned WIDTH = `TB_RAM_WIDTH;
`else
  localparam int unsigned WIDTH = 13;
`endif
`ifdef TB_RAM_DEPTH
  localparam int unsigned DEPTH = `TB_RAM_DEPTH;
`else
  localparam int unsigned DEPTH = 24;
`endif
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = 2 * CYCLES;

  logic clk;
  logic rst_n;
  logic read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [WIDTH-1:0] read_data;
  logic read_err;
  logic read_corrected;
  logic write_en;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic err_inject;
  logic inject_multi;
  logic [7:0] inject_position;
  rhm_ram_pkg::ram_err_inject_t err_inject_word;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rhm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .re_i        (read_en),
      .raddr_i     (read_addr),
      .rdata_o     (read_data),
      .rcorr_o     (read_corrected),
      .rerr_o      (read_err),
      .we_i        (write_en),
      .waddr_i     (write_addr),
      .wdata_i     (write_data),
      .err_inject_i(err_inject_word)
  );

  // Either kind of injection stores a bad parity bit
  always_comb begin
    err_inject_word = '0;
    err_inject_word.bit_pos = inject_position;
    if (err_inject) begin
      err_inject_word.multi  = inject_multi;
      err_inject_word.single = !inject_multi;
    end
  end

`ifdef RHM_ASAP7_MACROS
`ifndef TB_MACRO_LANES
  `define TB_MACRO_LANES 1
`endif
  // Macro layout, which only elaborates when the array maps to macros
  initial begin
    if (dut.gen_macro.BANKS != `TB_MACRO_BANKS || dut.gen_macro.COLS != `TB_MACRO_COLS ||
        dut.gen_macro.LANES != `TB_MACRO_LANES) begin
      $fatal(1, "macro layout %0d deep, %0d wide, %0d words a row", dut.gen_macro.BANKS,
             dut.gen_macro.COLS, dut.gen_macro.LANES);
    end
  end
`endif

  // Array model with a bad-parity flag per word
  logic [WIDTH-1:0] model_data[DEPTH];
  bit model_bad[DEPTH];
  bit model_written[DEPTH];
  bit model_inject;

  // Expected result of the read in flight, and the word to hold after it
  bit expect_valid;
  bit expect_collision;
  logic [WIDTH-1:0] expect_data;
  bit expect_err;

  int unsigned seed;
  int unsigned reads_checked;
  int unsigned errors_seen;
  int unsigned holds_checked;
  int unsigned collisions;
  int unsigned held_injections;
  int unsigned dropped_injections;
  bit four_state;
  logic x_probe;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_ram_1r1w still running after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Mostly near the last write, to meet read-after-write and collisions often
  function automatic logic [ADDR_W-1:0] pick_addr(logic [ADDR_W-1:0] near);
    if (chance(30)) begin
      return near;
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    bit read_last;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);

    // A simulator with X shows it on a collided read
    x_probe = 'x;
    four_state = $isunknown(x_probe);

    read_en = 1'b0;
    write_en = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    err_inject = 1'b0;
    inject_multi = 1'b0;
    inject_position = '0;
    read_last = 1'b0;
    model_inject = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Result of the read issued one cycle ago, or the held word
      if (expect_valid && (read_last || !expect_collision)) begin
        if (expect_collision) begin
          if (four_state && !$isunknown(read_data)) begin
            $fatal(1, "collided read returned known data %h", read_data);
          end
        end else begin
          if (read_data !== expect_data || read_err !== expect_err || read_corrected !== 1'b0) begin
            $fatal(1, "read data %h error %b corrected %b, expected %h error %b", read_data,
                   read_err, read_corrected, expect_data, expect_err);
          end
          if (read_last) begin
            reads_checked++;
            errors_seen += expect_err;
          end else begin
            holds_checked++;
          end
        end
      end

      // Next access
      read_en = chance(60);
      read_addr = pick_addr(write_addr);
      write_en = chance(60);
      write_addr = pick_addr(read_addr);
      write_data = WIDTH'($urandom);
      err_inject = chance(5);
      inject_multi = chance(50);
      inject_position = 8'($urandom);

      // A reset now and then drops an injection still waiting for its write
      if (!rst_n) begin
        rst_n = 1'b1;
      end else if (chance(2)) begin
        rst_n = 1'b0;
        dropped_injections += model_inject;
        model_inject = 1'b0;
      end

      // Model the edge to come; a read sees the contents before the write
      read_last = read_en;
      if (read_en) begin
        expect_valid = model_written[read_addr];
        expect_collision = write_en && (write_addr == read_addr);
        expect_data = model_data[read_addr];
        expect_err = model_bad[read_addr];
        collisions += expect_collision;
      end
      if (write_en) begin
        model_data[write_addr] = write_data;
        model_bad[write_addr] = err_inject || model_inject;
        model_written[write_addr] = 1'b1;
        held_injections += model_inject && !err_inject;
        model_inject = 1'b0;
      end else if (err_inject && rst_n) begin
        model_inject = 1'b1;
      end
    end

    if (reads_checked < CYCLES / 3 || errors_seen < 100 || holds_checked < 1000 ||
        collisions < 100 || held_injections < 100 || dropped_injections < 5) begin
      $fatal(
          1,
          "weak stimulus: %0d reads, %0d errors, %0d holds, %0d collisions, %0d held and %0d dropped injections",
          reads_checked, errors_seen, holds_checked, collisions, held_injections,
          dropped_injections);
    end
    $display("tb_rhm_ram_1r1w: %0d x %0d, %0d reads, %0d errors, %0d collisions, X checked %0d",
             DEPTH, WIDTH, reads_checked, errors_seen, collisions, four_state);
    $display("tb_rhm_ram_1r1w: %0d injections held for a later write, %0d dropped by reset",
             held_injections, dropped_injections);
    $display("PASS tb_rhm_ram_1r1w");
    $finish;
  end

endmodule
