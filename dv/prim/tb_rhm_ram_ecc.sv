// Both RAM wrappers with the SECDED or parity option against an array model

module tb_rhm_ram_ecc;

  import rhm_ram_pkg::*;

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
`ifdef TB_RAM_ECC
  localparam bit ECC = `TB_RAM_ECC;
`else
  localparam bit ECC = 1'b1;
`endif
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 4 * CYCLES + 8000;

  // Kinds of damage a stored word can carry
  typedef enum int {
    WORD_CLEAN,
    WORD_SINGLE,
    WORD_MULTI
  } damage_e;

  logic clk;
  logic rst_n;

  // Two-port wrapper
  logic tp_read_en;
  logic [ADDR_W-1:0] tp_read_addr;
  logic [WIDTH-1:0] tp_read_data;
  logic tp_read_err;
  logic tp_read_corr;
  logic tp_write_en;
  logic [ADDR_W-1:0] tp_write_addr;
  logic [WIDTH-1:0] tp_write_data;
  ram_err_inject_t tp_inject;

  // Single-port wrapper
  logic sp_req;
  logic sp_write_en;
  logic [ADDR_W-1:0] sp_addr;
  logic [WIDTH-1:0] sp_write_data;
  logic [WIDTH-1:0] sp_read_data;
  logic sp_read_err;
  logic sp_read_corr;
  ram_err_inject_t sp_inject;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rhm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ECC  (ECC)
  ) u_two_port (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .re_i        (tp_read_en),
      .raddr_i     (tp_read_addr),
      .rdata_o     (tp_read_data),
      .rerr_o      (tp_read_err),
      .rcorr_o     (tp_read_corr),
      .we_i        (tp_write_en),
      .waddr_i     (tp_write_addr),
      .wdata_i     (tp_write_data),
      .err_inject_i(tp_inject)
  );

  rhm_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ECC  (ECC)
  ) u_single_port (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_i       (sp_req),
      .we_i        (sp_write_en),
      .addr_i      (sp_addr),
      .wdata_i     (sp_write_data),
      .rdata_o     (sp_read_data),
      .rerr_o      (sp_read_err),
      .rcorr_o     (sp_read_corr),
      .err_inject_i(sp_inject)
  );

  int unsigned seed;
  int unsigned failures;
  bit four_state;
  logic x_probe;

  // Coverage of the checks, per wrapper: 0 two-port, 1 single-port
  int unsigned positions_corrected[2];
  int unsigned positions_detected[2];
  int unsigned reads_checked[2];
  int unsigned singles_seen[2];
  int unsigned multis_seen[2];
  int unsigned holds_checked[2];
  int unsigned held_injections[2];
  int unsigned dropped_injections[2];
  int unsigned replaced_injections[2];

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_ram_ecc still running after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic ram_err_inject_t make_inject(damage_e kind, int unsigned position);
    ram_err_inject_t inject;
    inject.multi   = kind == WORD_MULTI;
    inject.single  = kind == WORD_SINGLE;
    inject.bit_pos = 8'(position);
    return inject;
  endfunction

  // More often while a request is held, so that later ones replace it
  function automatic damage_e random_damage(input damage_e pending);
    if (!chance(pending == WORD_CLEAN ? 6 : 25)) return WORD_CLEAN;
    return chance(50) ? WORD_SINGLE : WORD_MULTI;
  endfunction

  // What a read of a word with this damage must return. A word with two bits
  // flipped under SECDED may return any data.
  function automatic void check_read(
      input int unsigned port, input string what, input logic [WIDTH-1:0] data, input logic err,
      input logic corr, input logic [WIDTH-1:0] written, input damage_e kind);
    logic want_err;
    logic want_corr;
    bit   data_known;
    want_err   = ECC ? (kind == WORD_MULTI) : (kind != WORD_CLEAN);
    want_corr  = ECC && kind == WORD_SINGLE;
    data_known = !(ECC && kind == WORD_MULTI);
    if (err !== want_err || corr !== want_corr || (data_known && data !== written)) begin
      failures++;
      $error("%s port %0d %s: data %h rerr %b rcorr %b, expected data %h rerr %b rcorr %b",
             ECC ? "SECDED" : "parity", port, what, data, err, corr, written, want_err, want_corr);
      if (failures >= 10) $fatal(1, "tb_rhm_ram_ecc: %0d failures", failures);
    end
  endfunction

  // Every position of one word, each damage kind, written with the injection
  // in its own cycle or held from an earlier one
  task automatic sweep_two_port(input logic [ADDR_W-1:0] addr);
    for (int kind = WORD_SINGLE; kind <= WORD_MULTI; kind++) begin
      for (int unsigned position = 0; position < 256; position++) begin
        logic [WIDTH-1:0] data;
        bit held;
        data = WIDTH'({$urandom, $urandom, $urandom});
        held = chance(30);

        @(negedge clk);
        tp_inject = make_inject(damage_e'(kind), position);
        if (held) begin
          @(negedge clk);
          tp_inject = '0;
          repeat ($urandom_range(3)) @(negedge clk);
        end
        tp_write_en   = 1'b1;
        tp_write_addr = addr;
        tp_write_data = data;
        @(negedge clk);
        tp_inject = '0;
        tp_write_en = 1'b0;
        tp_read_en = 1'b1;
        tp_read_addr = addr;
        @(negedge clk);
        tp_read_en = 1'b0;
        check_read(0, $sformatf("position %0d", position), tp_read_data, tp_read_err, tp_read_corr,
                   data, damage_e'(kind));

        // The flags hold with the data, and the array keeps the damage
        @(negedge clk);
        check_read(0, $sformatf("position %0d held", position), tp_read_data, tp_read_err,
                   tp_read_corr, data, damage_e'(kind));
        tp_read_en = 1'b1;
        @(negedge clk);
        tp_read_en = 1'b0;
        check_read(0, $sformatf("position %0d read again", position), tp_read_data, tp_read_err,
                   tp_read_corr, data, damage_e'(kind));

        // A clean write repairs the word
        tp_write_en   = 1'b1;
        tp_write_data = ~data;
        @(negedge clk);
        tp_write_en = 1'b0;
        tp_read_en  = 1'b1;
        @(negedge clk);
        tp_read_en = 1'b0;
        check_read(0, $sformatf("position %0d rewritten", position), tp_read_data, tp_read_err,
                   tp_read_corr, ~data, WORD_CLEAN);
        if (kind == WORD_SINGLE) positions_corrected[0]++;
        else positions_detected[0]++;
      end
    end
  endtask

  task automatic sweep_single_port(input logic [ADDR_W-1:0] addr);
    for (int kind = WORD_SINGLE; kind <= WORD_MULTI; kind++) begin
      for (int unsigned position = 0; position < 256; position++) begin
        logic [WIDTH-1:0] data;
        bit held;
        data = WIDTH'({$urandom, $urandom, $urandom});
        held = chance(30);

        @(negedge clk);
        sp_inject = make_inject(damage_e'(kind), position);
        if (held) begin
          @(negedge clk);
          sp_inject = '0;
          repeat ($urandom_range(3)) @(negedge clk);
        end
        sp_req = 1'b1;
        sp_write_en = 1'b1;
        sp_addr = addr;
        sp_write_data = data;
        @(negedge clk);
        sp_inject   = '0;
        sp_write_en = 1'b0;
        @(negedge clk);
        sp_req = 1'b0;
        check_read(1, $sformatf("position %0d", position), sp_read_data, sp_read_err, sp_read_corr,
                   data, damage_e'(kind));
        @(negedge clk);
        check_read(1, $sformatf("position %0d held", position), sp_read_data, sp_read_err,
                   sp_read_corr, data, damage_e'(kind));
        sp_req = 1'b1;
        @(negedge clk);
        check_read(1, $sformatf("position %0d read again", position), sp_read_data, sp_read_err,
                   sp_read_corr, data, damage_e'(kind));
        sp_write_en   = 1'b1;
        sp_write_data = ~data;
        @(negedge clk);
        sp_write_en = 1'b0;
        @(negedge clk);
        sp_req = 1'b0;
        check_read(1, $sformatf("position %0d rewritten", position), sp_read_data, sp_read_err,
                   sp_read_corr, ~data, WORD_CLEAN);
        if (kind == WORD_SINGLE) positions_corrected[1]++;
        else positions_detected[1]++;
      end
    end
  endtask

  // Random traffic on both wrappers at once, each against its own model
  logic [WIDTH-1:0] tp_model_data[DEPTH];
  damage_e tp_model_damage[DEPTH];
  bit tp_model_written[DEPTH];
  logic [WIDTH-1:0] sp_model_data[DEPTH];
  damage_e sp_model_damage[DEPTH];
  bit sp_model_written[DEPTH];

  task automatic random_traffic();
    damage_e tp_pending;
    damage_e sp_pending;
    bit tp_expect_valid;
    bit tp_expect_collision;
    bit tp_read_last;
    logic [WIDTH-1:0] tp_expect_data;
    damage_e tp_expect_damage;
    bit sp_expect_valid;
    bit sp_read_last;
    logic [WIDTH-1:0] sp_expect_data;
    damage_e sp_expect_damage;
    logic [ADDR_W-1:0] sp_last_write;

    tp_pending = WORD_CLEAN;
    sp_pending = WORD_CLEAN;
    tp_expect_valid = 1'b0;
    tp_expect_collision = 1'b0;
    tp_read_last = 1'b0;
    sp_expect_valid = 1'b0;
    sp_read_last = 1'b0;
    sp_last_write = '0;
    foreach (tp_model_written[i]) tp_model_written[i] = 1'b0;
    foreach (sp_model_written[i]) sp_model_written[i] = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      damage_e tp_kind;
      damage_e sp_kind;
      @(negedge clk);

      // Results of the reads of the last edge, or the held words
      if (tp_expect_valid && (tp_read_last || !tp_expect_collision)) begin
        if (tp_expect_collision) begin
          if (four_state && !$isunknown(tp_read_data)) begin
            $fatal(1, "collided read returned known data %h", tp_read_data);
          end
        end else begin
          check_read(0, "random read", tp_read_data, tp_read_err, tp_read_corr, tp_expect_data,
                     tp_expect_damage);
          if (tp_read_last) begin
            reads_checked[0]++;
            singles_seen[0] += tp_expect_damage == WORD_SINGLE;
            multis_seen[0] += tp_expect_damage == WORD_MULTI;
          end else begin
            holds_checked[0]++;
          end
        end
      end
      if (sp_expect_valid) begin
        check_read(1, "random read", sp_read_data, sp_read_err, sp_read_corr, sp_expect_data,
                   sp_expect_damage);
        if (sp_read_last) begin
          reads_checked[1]++;
          singles_seen[1] += sp_expect_damage == WORD_SINGLE;
          multis_seen[1] += sp_expect_damage == WORD_MULTI;
        end else begin
          holds_checked[1]++;
        end
      end

      // Next accesses, often to the last word written
      tp_read_en = chance(60);
      tp_read_addr = chance(30) ? tp_write_addr : ADDR_W'($urandom_range(DEPTH - 1));
      tp_write_en = chance(60);
      tp_write_addr = chance(30) ? tp_read_addr : ADDR_W'($urandom_range(DEPTH - 1));
      tp_write_data = WIDTH'({$urandom, $urandom, $urandom});
      tp_kind = random_damage(tp_pending);
      tp_inject = make_inject(tp_kind, $urandom_range(255));
      sp_req = chance(80);
      sp_write_en = chance(50);
      sp_addr = chance(40) ? sp_last_write : ADDR_W'($urandom_range(DEPTH - 1));
      sp_write_data = WIDTH'({$urandom, $urandom, $urandom});
      sp_kind = random_damage(sp_pending);
      sp_inject = make_inject(sp_kind, $urandom_range(255));

      // A reset now and then drops the injections still held
      if (!rst_n) begin
        rst_n = 1'b1;
      end else if (chance(2)) begin
        rst_n = 1'b0;
        dropped_injections[0] += tp_pending != WORD_CLEAN;
        dropped_injections[1] += sp_pending != WORD_CLEAN;
        tp_pending = WORD_CLEAN;
        sp_pending = WORD_CLEAN;
      end

      // Two-port model: a read sees the contents before the write
      tp_read_last = tp_read_en;
      if (tp_read_en) begin
        tp_expect_valid = tp_model_written[tp_read_addr];
        tp_expect_collision = tp_write_en && tp_write_addr == tp_read_addr;
        tp_expect_data = tp_model_data[tp_read_addr];
        tp_expect_damage = tp_model_damage[tp_read_addr];
      end
      if (tp_write_en) begin
        tp_model_data[tp_write_addr] = tp_write_data;
        tp_model_damage[tp_write_addr] = tp_kind != WORD_CLEAN ? tp_kind : tp_pending;
        tp_model_written[tp_write_addr] = 1'b1;
        held_injections[0] += tp_pending != WORD_CLEAN && tp_kind == WORD_CLEAN;
        tp_pending = WORD_CLEAN;
      end else if (tp_kind != WORD_CLEAN && rst_n) begin
        replaced_injections[0] += tp_pending != WORD_CLEAN && tp_pending != tp_kind;
        tp_pending = tp_kind;
      end

      // Single-port model
      sp_read_last = sp_req && !sp_write_en;
      if (sp_read_last) begin
        sp_expect_valid  = sp_model_written[sp_addr];
        sp_expect_data   = sp_model_data[sp_addr];
        sp_expect_damage = sp_model_damage[sp_addr];
      end
      if (sp_req && sp_write_en) begin
        sp_model_data[sp_addr] = sp_write_data;
        sp_model_damage[sp_addr] = sp_kind != WORD_CLEAN ? sp_kind : sp_pending;
        sp_model_written[sp_addr] = 1'b1;
        sp_last_write = sp_addr;
        held_injections[1] += sp_pending != WORD_CLEAN && sp_kind == WORD_CLEAN;
        sp_pending = WORD_CLEAN;
      end else if (sp_kind != WORD_CLEAN && rst_n) begin
        replaced_injections[1] += sp_pending != WORD_CLEAN && sp_pending != sp_kind;
        sp_pending = sp_kind;
      end
    end
    @(negedge clk);
    tp_read_en = 1'b0;
    tp_write_en = 1'b0;
    tp_inject = '0;
    sp_req = 1'b0;
    sp_inject = '0;
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    x_probe = 'x;
    four_state = $isunknown(x_probe);

    tp_read_en = 1'b0;
    tp_read_addr = '0;
    tp_write_en = 1'b0;
    tp_write_addr = '0;
    tp_write_data = '0;
    tp_inject = '0;
    sp_req = 1'b0;
    sp_write_en = 1'b0;
    sp_addr = '0;
    sp_write_data = '0;
    sp_inject = '0;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // Exhaustive positions on one word of each wrapper, then random traffic
    sweep_two_port(ADDR_W'($urandom_range(DEPTH - 1)));
    sweep_single_port(ADDR_W'($urandom_range(DEPTH - 1)));
    random_traffic();

    for (int port = 0; port < 2; port++) begin
      if (positions_corrected[port] != 256 || positions_detected[port] != 256 ||
          reads_checked[port] < CYCLES / 4 || singles_seen[port] < 50 || multis_seen[port] < 50 ||
          holds_checked[port] < 1000 || held_injections[port] < 50 ||
          dropped_injections[port] < 3 || replaced_injections[port] < 5) begin
        $fatal(
            1,
            "weak stimulus, port %0d: %0d and %0d positions, %0d reads, %0d single and %0d double, %0d holds, %0d held, %0d dropped and %0d replaced injections",
            port, positions_corrected[port], positions_detected[port], reads_checked[port],
            singles_seen[port], multis_seen[port], holds_checked[port], held_injections[port],
            dropped_injections[port], replaced_injections[port]);
      end
      $display(
          "tb_rhm_ram_ecc: port %0d, %0d reads, %0d single-bit and %0d double-bit words read, %0d holds, %0d held, %0d dropped and %0d replaced injections",
          port, reads_checked[port], singles_seen[port], multis_seen[port], holds_checked[port],
          held_injections[port], dropped_injections[port], replaced_injections[port]);
    end
    if (failures != 0) $fatal(1, "tb_rhm_ram_ecc: %0d failures", failures);
    $display("tb_rhm_ram_ecc: %0d x %0d, %s, every position of one word of each wrapper", DEPTH,
             WIDTH, ECC ? "SECDED" : "parity");
    $display("PASS tb_rhm_ram_ecc");
    $finish;
  end

endmodule
