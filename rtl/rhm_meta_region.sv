// Client regions and table rows of the metadata port
//
// The bounds are formed from the static configuration one register stage
// ahead, so each head row meets only two compares per range.
`include "rhm_assert.svh"

module rhm_meta_region
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input static_cfg_t cfg_i,

    input  row_t [NUM_META_CLIENTS-1:0] row_i,
    output logic [NUM_META_CLIENTS-1:0] region_ok_o,
    output logic [NUM_META_CLIENTS-1:0] table_row_o
);

  localparam int unsigned NC = NUM_META_CLIENTS;
  localparam int unsigned BOUND_W = ROW_W + 1;
  localparam int unsigned RANGES = 2;

  typedef logic [BOUND_W-1:0] bound_t;

  function automatic bound_t offset_row(row_t base, bound_t offset);
    return bound_t'(base) + offset;
  endfunction

  // Bounds, one register stage after the static configuration
  bound_t [NC-1:0][RANGES-1:0] region_lo_q;
  bound_t [NC-1:0][RANGES-1:0] region_hi_q;
  bound_t table_lo_q;
  bound_t table_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_lo_q <= '0;
      region_hi_q <= '0;
      table_lo_q  <= '0;
      table_hi_q  <= '0;
    end else begin
      table_lo_q <= bound_t'(cfg_i.table_base);
      table_hi_q <= offset_row(cfg_i.table_base, bound_t'(TABLE_ROWS));

      region_lo_q[CLIENT_RCC][0] <= offset_row(cfg_i.table_base, bound_t'(RCT_ROW_OFFSET));
      region_hi_q[CLIENT_RCC][0] <= offset_row(
          cfg_i.table_base, bound_t'(RCT_ROW_OFFSET + RCT_DRAM_ROWS)
      );
      region_lo_q[CLIENT_RCC][1] <= '0;
      region_hi_q[CLIENT_RCC][1] <= '0;

      region_lo_q[CLIENT_WALK][0] <= offset_row(cfg_i.table_base, bound_t'(FPT_ROW_OFFSET));
      region_hi_q[CLIENT_WALK][0] <= offset_row(
          cfg_i.table_base, bound_t'(FPT_ROW_OFFSET + 2 * FPT_DRAM_ROWS)
      );
      region_lo_q[CLIENT_WALK][1] <= '0;
      region_hi_q[CLIENT_WALK][1] <= '0;

      // Home rows and both quarantine halves form one range from row 0
      region_lo_q[CLIENT_COPY][0] <= '0;
      region_hi_q[CLIENT_COPY][0] <= offset_row(cfg_i.quar_base, bound_t'(2 * QUAR_ROWS_PER_HALF));
      region_lo_q[CLIENT_COPY][1] <= offset_row(cfg_i.table_base, bound_t'(FPT_ROW_OFFSET));
      region_hi_q[CLIENT_COPY][1] <= offset_row(cfg_i.table_base, bound_t'(TABLE_ROWS_USED));

      region_lo_q[CLIENT_INIT][0] <= bound_t'(cfg_i.table_base);
      region_hi_q[CLIENT_INIT][0] <= offset_row(cfg_i.table_base, bound_t'(TABLE_ROWS));
      region_lo_q[CLIENT_INIT][1] <= '0;
      region_hi_q[CLIENT_INIT][1] <= '0;
    end
  end

  // Checks per head
  for (genvar client = 0; client < NC; client++) begin : g_client
    bound_t row;

    assign row = bound_t'(row_i[client]);

    always_comb begin
      region_ok_o[client] = 1'b0;
      for (int unsigned range = 0; range < RANGES; range++) begin
        if ((row >= region_lo_q[client][range]) && (row < region_hi_q[client][range])) begin
          region_ok_o[client] = 1'b1;
        end
      end
    end

    assign table_row_o[client] = (row >= table_lo_q) && (row < table_hi_q);
  end

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i};

  `RHM_ASSERT(
      RctInsideTable,
      (region_lo_q[CLIENT_RCC][0] >= table_lo_q) && (region_hi_q[CLIENT_RCC][0] <= table_hi_q))

endmodule
