// Formal stand-in for rhm_ram_1r1w (pointer cache)
//
// The array starts at zero, and only the words that are not zero are kept,
// each with its address. The proof's requests name two rows, so the pointer
// cache holds at most two such words and ENTRIES of them are enough; the
// assertion word_room says so. A read of the word being written returns the
// free input collide_word_i, which rhm_remap leaves unconnected, as the
// wrapper returns an undefined word.
module rhm_ram_1r1w
  import rhm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    parameter  bit          ECC    = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         re_i,
    input  logic            [ADDR_W-1:0] raddr_i,
    output logic            [ WIDTH-1:0] rdata_o,
    output logic                         rcorr_o,
    output logic                         rerr_o,
    input  logic                         we_i,
    input  logic            [ADDR_W-1:0] waddr_i,
    input  logic            [ WIDTH-1:0] wdata_i,
    input  ram_err_inject_t              err_inject_i,
    input  logic            [ WIDTH-1:0] collide_word_i
);

  localparam int unsigned ENTRIES = 2;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  data;
  } word_t;

  word_t [ENTRIES-1:0] word_q;

  // Lookup
  logic write_hit;
  logic [ENTRIES-1:0] free;
  logic [WIDTH-1:0] read_data;

  always_comb begin
    write_hit = 1'b0;
    free = '0;
    read_data = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      write_hit |= word_q[index].valid && word_q[index].addr == waddr_i;
      free[index] = !word_q[index].valid;
      if (word_q[index].valid && word_q[index].addr == raddr_i) begin
        read_data = word_q[index].data;
      end
    end
  end

  // A word written to zero leaves the store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (we_i) begin
      for (int unsigned index = 0; index < ENTRIES; index++) begin
        if (word_q[index].valid && word_q[index].addr == waddr_i) begin
          word_q[index].valid <= wdata_i != '0;
          word_q[index].data  <= wdata_i;
        end else if (!write_hit && wdata_i != '0 && free[index] &&
                     (free & ((ENTRIES'(1) << index) - 1'b1)) == '0) begin
          word_q[index] <= '{valid: 1'b1, addr: waddr_i, data: wdata_i};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= (we_i && waddr_i == raddr_i) ? collide_word_i : read_data;
    end
  end

  assign rcorr_o = 1'b0;
  assign rerr_o  = 1'b0;

  always_comb begin
    if (rst_ni && we_i && wdata_i != '0 && !write_hit) begin
      word_room : assert (free != '0);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{err_inject_i};

endmodule
