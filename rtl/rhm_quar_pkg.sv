// Migration engine sizes and types shared by its submodules
package rhm_quar_pkg;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  // RPT lines: one column of the RPT row holds 16 slots of one bank
  localparam int unsigned RPT_COL_W = (SLOT_W > BANK_W + PTR_PER_LINE_W) ?
      SLOT_W - BANK_W - PTR_PER_LINE_W : 1;
  localparam int unsigned COLS_PER_HALF = QUAR_ROWS_PER_HALF / PTR_PER_LINE;
  localparam int unsigned RPT_COLS = 2 * COLS_PER_HALF;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS_PER_HALF + 1);
  localparam int unsigned ENTRY_W = PTR_BYTES * 8;

  typedef logic [RPT_COL_W-1:0] rpt_col_t;
  typedef logic [PTR_PER_LINE_W-1:0] entry_idx_t;
  typedef logic [SLOT_CNT_W-1:0] slot_cnt_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LINE_BITS-1:0] line_t;

  // Writes of one line in a cold start before it is given up
  localparam int unsigned COLD_TRIES = 4;

  // Copy buffer and the line counters of a row burst
  localparam int unsigned LINE_CNT_W = $clog2(LINES_PER_ROW + 1);
  typedef logic [LINE_CNT_W-1:0] line_cnt_t;

  // Pointer accesses
  typedef enum logic [1:0] {
    PTR_READ      = 2'd0,  // line a, falling back on line b
    PTR_READ_BOTH = 2'd1,  // both lines, a bad one rewritten from the other
    PTR_WRITE     = 2'd2   // one entry in both lines
  } ptr_op_e;

  typedef struct packed {
    ptr_op_e    op;
    logic       rpt;      // RPT line, for the entry checks
    logic       force_b;  // PTR_READ: rewrite line b from a good line a
    line_addr_t line_a;
    line_addr_t line_b;
    entry_idx_t entry;
    entry_t     value;
  } ptr_cmd_t;

  // Copies of one row burst
  typedef enum logic [0:0] {
    COPY_READ  = 1'b0,
    COPY_WRITE = 1'b1
  } copy_op_e;

  // Half states
  typedef enum logic [2:0] {
    HALF_WAIT  = 3'd0,
    HALF_FREE  = 3'd1,
    HALF_USED  = 3'd2,
    HALF_DRAIN = 3'd3,
    HALF_CLEAR = 3'd4,
    HALF_LOST  = 3'd5
  } half_e;

  // Slot of entry k of RPT column c in bank b
  function automatic slot_t rpt_slot(input rpt_col_t col, input entry_idx_t entry,
                                     input bank_t bank);
    return slot_t'({col, entry, bank});
  endfunction

  function automatic logic slot_half(input slot_t slot);
    return slot >= slot_t'(SLOTS_PER_HALF);
  endfunction

  // An entry is well formed when it is empty or valid with zero middle bits
  // and a value in range
  function automatic logic fpt_entry_bad(input entry_t raw);
    fpt_entry_t entry;
    entry = fpt_entry_t'(raw);
    if (!entry.valid) return raw != '0;
    return (entry.unused != '0) || (32'(entry.slot) >= 2 * SLOTS_PER_HALF);
  endfunction

  function automatic logic rpt_entry_bad(input entry_t raw, input row_t quar_base);
    rpt_entry_t entry;
    entry = rpt_entry_t'(raw);
    if (!entry.valid) return raw != '0;
    return (entry.unused != '0) || (entry.home.row >= quar_base);
  endfunction

  function automatic logic line_bad(input line_t line, input logic rpt, input row_t quar_base);
    logic bad;
    bad = 1'b0;
    for (int unsigned k = 0; k < PTR_PER_LINE; k++) begin
      bad |= rpt ? rpt_entry_bad(line[k*ENTRY_W+:ENTRY_W], quar_base) :
          fpt_entry_bad(line[k*ENTRY_W+:ENTRY_W]);
    end
    return bad;
  endfunction

  // Command on the RPT line pair of a slot
  function automatic ptr_cmd_t rpt_cmd(input ptr_op_e op, input slot_t slot, input row_t table_base,
                                       input entry_t value);
    ptr_cmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.rpt = 1'b1;
    cmd.line_a = rpt_line(slot, 1'b0, table_base);
    cmd.line_b = rpt_line(slot, 1'b1, table_base);
    cmd.entry = slot[BANK_W+:PTR_PER_LINE_W];
    cmd.value = value;
    return cmd;
  endfunction

  // Command on entry k of an FPT line pair
  function automatic ptr_cmd_t fpt_cmd(input ptr_op_e op, input line_addr_t line,
                                       input line_addr_t mirror, input entry_idx_t entry,
                                       input entry_t value);
    ptr_cmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.line_a = line;
    cmd.line_b = mirror;
    cmd.entry = entry;
    cmd.value = value;
    return cmd;
  endfunction

  function automatic entry_t line_entry(input line_t line, input entry_idx_t entry);
    return line[entry*ENTRY_W+:ENTRY_W];
  endfunction

endpackage
