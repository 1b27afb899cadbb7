// Keyed Bloom filters of the two quarantine halves
//
// Each half has two parts of 32,768 bits, and a row sets one bit in each, at a
// hash of the row id with the part's key. The parts are RAMs of 4,096 words of
// eight bits, so that a sweep writes eight bits per cycle, and a bit is set by
// reading its word and writing it back. A read returns, one cycle later,
// whether each half holds both bits of the row. After reset both filters are
// written with zeros, and a clear does the same for one half and then loads
// its keys afresh from the seed and a free-running LFSR.
`include "rhm_assert.svh"

module rhm_remap_filter
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    localparam int unsigned ROWID_W = $bits(row_addr_t),
    localparam int unsigned INDEX_W = 15,
    localparam int unsigned BIT_W   = 3,
    localparam int unsigned WORD_W  = 1 << BIT_W,
    localparam int unsigned ADDR_W  = INDEX_W - BIT_W,
    localparam int unsigned DEPTH   = 1 << ADDR_W
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                         [31:0] key_seed_i,
    input logic                                freeze_i,
    input rhm_ram_pkg::ram_err_inject_t        err_inject_i,

    // Lookup, answered in the next cycle
    input  logic            read_i,
    input  row_addr_t       read_row_i,
    output logic      [1:0] positive_o,

    // Bit set of an install: read of the two words, then their write. No
    // lookup may be made in the cycle of the read.
    input logic      set_read_i,
    input logic      set_i,
    input logic      set_half_i,
    input row_addr_t set_row_i,

    // Clear and re-key of one half
    input  logic       clear_start_i,
    input  logic       clear_half_i,
    output logic [1:0] clearing_o,
    output logic       clear_done_o,

    // Start-up clear of both halves
    output logic              init_busy_o,
    output logic [ADDR_W-1:0] init_addr_o
);

  typedef logic [ROWID_W-1:0] rowid_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [BIT_W-1:0] bit_t;
  typedef logic [WORD_W-1:0] word_t;

  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;
  localparam addr_t LAST_ADDR = addr_t'(DEPTH - 1);
  localparam int unsigned FOLD_SHIFT = 8;
  localparam int unsigned BANK_SEL_W = 3;
  localparam int unsigned BANKS = 1 << BANK_SEL_W;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;

  `RHM_ASSERT_INIT(RowIdWidth, ROWID_W >= 3 && ROWID_W <= 32)

  // Keyed hash: key mix, one chi step, fold to the index width
  function automatic index_t bloom_hash(input rowid_t row, input rowid_t key);
    rowid_t mixed;
    rowid_t chi;
    index_t index;
    mixed = row ^ key;
    for (int unsigned bit_pos = 0; bit_pos < ROWID_W; bit_pos++) begin
      chi[bit_pos] = mixed[bit_pos] ^ (!mixed[(bit_pos+1)%ROWID_W] && mixed[(bit_pos+2)%ROWID_W]);
    end
    // The upper bits fold in eight places down, so that no single chi term
    // reaches two bits that fold together
    index = '0;
    for (int unsigned bit_pos = 0; bit_pos < ROWID_W; bit_pos++) begin
      if (bit_pos < INDEX_W) begin
        index[bit_pos] ^= chi[bit_pos];
      end else begin
        index[(bit_pos-FOLD_SHIFT)%INDEX_W] ^= chi[bit_pos];
      end
    end
    return index;
  endfunction

  // Key LFSR and key derivation
  logic [31:0] lfsr_q;
  rowid_t key_new[2][2];
  rowid_t key_q[2][2];
  logic frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= 32'd1;
    end else begin
      lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : 32'd0);
    end
  end

  // Key k = 2 * half + part takes the LFSR turned left by 8k bits and the
  // seed turned right by 4k bits, so that the four keys differ
  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        key_new[half][part] = rowid_t'(
            ((lfsr_q << (16 * half + 8 * part)) | (lfsr_q >> (32 - 16 * half - 8 * part))) ^
            ((key_seed_i >> (8 * half + 4 * part)) | (key_seed_i << (32 - 8 * half - 4 * part))));
      end
    end
  end

  // Sweep state, shared by the start-up clear and the clear of one half
  logic init_q;
  logic [1:0] clearing_q;
  addr_t sweep_addr_q;
  logic sweep_last;
  logic clear_done_q;

  assign sweep_last = (init_q || (clearing_q != 2'b00)) && (sweep_addr_q == LAST_ADDR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      clearing_q   <= 2'b00;
      sweep_addr_q <= '0;
      clear_done_q <= 1'b0;
    end else begin
      clear_done_q <= 1'b0;
      if (init_q || (clearing_q != 2'b00)) begin
        sweep_addr_q <= sweep_addr_q + addr_t'(1);
      end
      if (sweep_last) begin
        init_q <= 1'b0;
        clearing_q <= 2'b00;
        clear_done_q <= !init_q;
      end
      if (clear_start_i) begin
        clearing_q[clear_half_i] <= 1'b1;
        sweep_addr_q <= '0;
      end
    end
  end

  // Keys follow the LFSR until frozen, and a half takes new ones at the end of its clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
      for (int unsigned half = 0; half < 2; half++) begin
        key_q[half][0] <= '0;
        key_q[half][1] <= '0;
      end
    end else begin
      if (freeze_i) begin
        frozen_q <= 1'b1;
      end
      for (int unsigned half = 0; half < 2; half++) begin
        if ((!frozen_q && !freeze_i) || (sweep_last && clearing_q[half])) begin
          key_q[half][0] <= key_new[half][0];
          key_q[half][1] <= key_new[half][1];
        end
      end
    end
  end

  // Filter parts
  logic [1:0][1:0] part_bit;
  logic set_capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_capture_q <= 1'b0;
    end else begin
      set_capture_q <= set_read_i;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : gen_half
    logic sweeping;
    logic blank;

    assign sweeping = init_q || clearing_q[half];
    assign blank = sweeping || (clear_start_i && (clear_half_i == 1'(half)));

    for (genvar part = 0; part < 2; part++) begin : gen_part
      index_t read_index;
      index_t set_index;
      addr_t read_addr;
      logic write;
      addr_t write_addr;
      word_t write_data;
      logic [BANKS-1:0] bank_write;
      logic [BANKS-1:0] bank_set;
      word_t [BANKS-1:0] bank_data;
      logic [BANKS-1:0] bank_error;
      logic [BANKS-1:0] bank_pick_q;
      logic forward_q;
      logic forward;
      addr_t look_addr;
      logic look_forward;
      logic look_set_q;
      logic [BANKS-1:0] look_pick_q;
      word_t forward_word_q;
      word_t set_word_q;

      assign read_index = bloom_hash(read_row_i, key_q[half][part]);
      assign set_index = bloom_hash(set_row_i, key_q[half][part]);
      assign read_addr = set_read_i ? set_index[INDEX_W-1:BIT_W] : read_index[INDEX_W-1:BIT_W];
      assign write = sweeping || (set_i && (set_half_i == 1'(half)));
      assign write_addr = sweeping ? sweep_addr_q : set_index[INDEX_W-1:BIT_W];
      assign write_data = sweeping ? '0 : (set_word_q | (word_t'(1) << set_index[BIT_W-1:0]));

      // Word a is in RAM a mod 8. A sweep writes all eight at once, each
      // eight times over.
      for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
        logic read_corrected;
        word_t bit_pick_q;

        assign bank_write[bank] = sweeping ||
            (write && write_addr[BANK_SEL_W-1:0] == BANK_SEL_W'(bank));

        rhm_ram_1r1w #(
            .WIDTH(WORD_W),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk_i,
            .rst_ni,
            .re_i   (read_i || set_read_i),
            .raddr_i(read_addr[ADDR_W-1:BANK_SEL_W]),
            .rdata_o(bank_data[bank]),
            .rcorr_o(read_corrected),
            .rerr_o (bank_error[bank]),
            .we_i   (bank_write[bank]),
            .waddr_i(write_addr[ADDR_W-1:BANK_SEL_W]),
            .wdata_i(write_data),
            .err_inject_i
        );

        // The lookup's bit of this RAM's word, where a parity error reads as a
        // set bit. Every RAM keeps its own copy of the bit select, so that no
        // select flop reaches the macros of all eight.
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            bit_pick_q <= '0;
          end else if (read_i || set_read_i) begin
            bit_pick_q <= word_t'(1) << read_index[BIT_W-1:0];
          end
        end

        assign bank_set[bank] = |(bank_data[bank] & bit_pick_q) || bank_error[bank];

        logic unused_corrected;
        assign unused_corrected = read_corrected;
      end

      // Selects of the read, as one-hot registers so that only AND-OR gates
      // follow the RAMs. A read of the word being written takes the written
      // word, because the RAM returns an undefined word for a read and write
      // of one address.
      assign forward = write && (sweeping ?
          write_addr[ADDR_W-1:BANK_SEL_W] == read_addr[ADDR_W-1:BANK_SEL_W] :
          write_addr == read_addr);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          forward_q <= 1'b0;
          forward_word_q <= '0;
          bank_pick_q <= '0;
        end else if (read_i || set_read_i) begin
          forward_q <= forward;
          forward_word_q <= write_data;
          bank_pick_q <= BANKS'(1) << read_addr[BANK_SEL_W-1:0];
        end
      end

      // The lookup's own selects also carry a forwarded bit and a half being
      // cleared, which reads as negative, so that the part's bit is one
      // AND-OR of the RAMs' bits. They load only on read_i, which never
      // comes with set_read_i, so they take the lookup's address straight
      // from the hash rather than from the RAMs' heavily loaded address select.
      assign look_addr = read_index[INDEX_W-1:BIT_W];
      assign look_forward = write && (sweeping ?
          write_addr[ADDR_W-1:BANK_SEL_W] == look_addr[ADDR_W-1:BANK_SEL_W] :
          write_addr == look_addr);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          look_set_q  <= 1'b0;
          look_pick_q <= '0;
        end else if (read_i) begin
          look_set_q  <= !blank && look_forward && write_data[read_index[BIT_W-1:0]];
          look_pick_q <= (blank || look_forward) ? '0 : BANKS'(1) << look_addr[BANK_SEL_W-1:0];
        end
      end

      `RHM_ASSERT_IMPLY(LookAddrIsRead, read_i, look_addr == read_addr)

      // The word of a set, all ones after a parity error, so that a bad word
      // only adds false positives
      word_t set_data;
      logic  set_error;

      always_comb begin
        set_data  = '0;
        set_error = 1'b0;
        for (int bank = 0; bank < BANKS; bank++) begin
          set_data |= bank_pick_q[bank] ? bank_data[bank] : '0;
          set_error |= bank_pick_q[bank] && bank_error[bank];
        end
      end

      always_ff @(posedge clk_i) begin
        if (set_capture_q) begin
          set_word_q <= forward_q ? forward_word_q : (set_error ? '1 : set_data);
        end
      end

      assign part_bit[half][part] = look_set_q || |(bank_set & look_pick_q);
    end

    assign positive_o[half] = part_bit[half][0] && part_bit[half][1];
  end

  assign clearing_o   = clearing_q;
  assign clear_done_o = clear_done_q;
  assign init_busy_o  = init_q;
  assign init_addr_o  = sweep_addr_q;

  `RHM_ASSERT_IMPLY(ClearIdle, clear_start_i, !init_q && (clearing_q == 2'b00))
  `RHM_ASSERT_IMPLY(SetNotSweeping, set_i, !init_q && !clearing_q[set_half_i])
  `RHM_ASSERT_IMPLY(SetReadNotSweeping, set_read_i, !init_q && !clearing_q[set_half_i])
  `RHM_ASSERT_IMPLY(SetReadAlone, set_read_i, !read_i)
  `RHM_ASSERT_IMPLY(ClearNotDuringSet, clear_start_i, !set_read_i && !set_capture_q)

endmodule
