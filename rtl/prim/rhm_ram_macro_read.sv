// Read side of a RAM built from macro banks: the word of the bank addressed a
// cycle earlier, or the last word read when the cycle before had no read
`include "rhm_assert.svh"

module rhm_ram_macro_read #(
    parameter int unsigned WORD_W = 8,
    parameter int unsigned BANKS  = 1
) (
    input  logic                          clk_i,
    input  logic                          read_i,
    input  logic [ BANKS-1:0]             bank_hit_i,
    input  logic [ BANKS-1:0][WORD_W-1:0] bank_word_i,
    output logic [WORD_W-1:0]             read_word_o
);

  logic read_fresh_q;
  logic [WORD_W-1:0] fresh_word;
  logic [WORD_W-1:0] held_word_q;

  always_ff @(posedge clk_i) begin
    read_fresh_q <= read_i;
  end

  // Bank of the word read, by a one-hot select one cycle behind the address.
  // A single bank takes no select, because its one flop would fan out to
  // every bit of a word that can be many macros wide.
  if (BANKS > 1) begin : gen_bank_select
    logic [BANKS-1:0] read_bank_q;

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_bank_q <= bank_hit_i;
      end
    end

    always_comb begin
      fresh_word = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        fresh_word |= bank_word_i[bank] & {WORD_W{read_bank_q[bank]}};
      end
    end
  end else begin : gen_one_bank
    logic unused_hit;

    assign fresh_word = bank_word_i[0];
    assign unused_hit = bank_hit_i[0];
  end

  // The macros do not promise to hold their outputs between reads, so the
  // last word read is kept here.
  always_ff @(posedge clk_i) begin
    if (read_fresh_q) begin
      held_word_q <= fresh_word;
    end
  end

  assign read_word_o = read_fresh_q ? fresh_word : held_word_q;

  // The address checks skip the first clock edge. The callers' registers
  // are cleared by that edge when the block's reset release starts low, which
  // gives them no reset edge to act on before it.
  `RHM_FIRST_EDGE(edge_seen)
  `RHM_ASSERT_IMPLY(BankOneHot, read_i, $onehot(bank_hit_i), clk_i, edge_seen)

endmodule
