// Row-count cache sizes and types shared by its submodules
package rhm_rcc_pkg;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  // Miss entries are split evenly between the ranks
  localparam int unsigned RANK_MISS = MISS_ENTRIES / NUM_RANKS;
  localparam int unsigned RANK_MISS_W = clog2_min1(RANK_MISS);
  localparam int unsigned WB_SLOTS = (RANK_MISS >= 8) ? 8 : 4;
  localparam int unsigned WB_SLOT_W = clog2_min1(WB_SLOTS);
  localparam int unsigned WB_CNT_W = $clog2(WB_SLOTS + 1);
  localparam int unsigned MISS_CNT_W = $clog2(RANK_MISS + 1);

  // RCT line of a row: the bank, and the row without its byte bits
  localparam int unsigned BYTE_W = $clog2(RCT_ROWS_PER_LINE);
  localparam int unsigned LROW_W = (ROW_W > BYTE_W) ? ROW_W - BYTE_W : 1;
  localparam int unsigned RCT_ROWS_PER_DRAM_ROW = ROW_BYTES * 8 / COUNT_W;
  localparam int unsigned RCT_DRAM_ROW_SHIFT = $clog2(RCT_ROWS_PER_DRAM_ROW);

  // Cache entry
  localparam int unsigned SET_W = RCC_SET_W;
  localparam int unsigned TAG_W = RBANK_W + ROW_W - SET_W;

  // Count-event FIFO of a rank
  localparam int unsigned RCC_EVT_DEPTH = 4;
  localparam int unsigned RCC_EVT_USED_W = $clog2(RCC_EVT_DEPTH + 1);

  // Group parts: one initializing write per RCT line of the group
  localparam int unsigned PART_W = clog2_min1(GROUP_LINES);

  // Metadata tags: {write, rank, slot or miss entry}
  localparam int unsigned CTAG_IDX_W = (RANK_MISS_W > WB_SLOT_W) ? RANK_MISS_W : WB_SLOT_W;

  typedef logic [LROW_W-1:0] lrow_t;
  typedef logic [BYTE_W-1:0] byte_idx_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [RANK_MISS_W-1:0] miss_idx_t;
  typedef logic [WB_SLOT_W-1:0] slot_idx_t;
  typedef logic [WB_SLOTS-1:0] slot_vec_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;

  typedef struct packed {
    rbank_t bank;
    lrow_t  lrow;
  } rcc_line_t;

  // An entry with careful set marks its set as having lost a count in the
  // epoch of ebit, whether or not it holds a row itself
  typedef struct packed {
    logic   valid;
    logic   ebit;
    logic   dirty;
    logic   careful;
    tag_t   tag;
    count_t count;
  } rcc_entry_t;

  // Pipeline op kinds
  typedef enum logic [2:0] {
    PK_INC   = 3'd0,
    PK_INIT  = 3'd1,
    PK_DEC   = 3'd2,
    PK_FILL  = 3'd3,
    PK_SCRUB = 3'd4,
    // Report of a miss entry of the previous epoch that held increments
    PK_LATE  = 3'd5
  } pipe_kind_e;

  // Outcome of the lookup in S1
  typedef enum logic [2:0] {
    ACT_HIT   = 3'd0,
    ACT_MERGE = 3'd1,
    ACT_SERVE = 3'd2,
    ACT_WAIT  = 3'd3,
    ACT_SHARE = 3'd4,
    ACT_READ  = 3'd5,
    ACT_OTHER = 3'd6
  } pipe_act_e;

  // Miss entry states
  typedef enum logic [3:0] {
    MS_FREE = 4'd0,
    MS_WAIT_LINE = 4'd1,
    MS_READ_REQ = 4'd2,
    MS_WAIT_RSP = 4'd3,
    MS_FILL_READY = 4'd4,
    MS_FILL_BUSY = 4'd5,
    MS_ZOMBIE = 4'd6,
    MS_DROP = 4'd7,
    MS_REPAIR = 4'd8
  } miss_state_e;

  // Op in the pipeline of a rank
  typedef struct packed {
    pipe_kind_e kind;
    rbank_t bank;
    row_t row;
    rcc_line_t line;
    set_t set;
    tag_t tag;
    count_t value;
    epoch_t epoch;
    logic ebit;
    miss_idx_t midx;
    logic last_part;
    job_mask_t ack;
  } rcc_pipe_op_t;

  // Count event with the number of ACTs it resolves
  typedef struct packed {
    cnt_evt_t evt;
    count_t   acts;
  } rcc_evt_t;

  // The helpers take whole rows and banks and use only some of their bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(input rbank_t bank, input row_t row);
    logic [SET_W+RBANK_W-1:0] spread;
    spread = {bank, {SET_W{1'b0}}} >> RBANK_W;
    return row[SET_W-1:0] ^ spread[SET_W-1:0];
  endfunction

  function automatic tag_t tag_of(input rbank_t bank, input row_t row);
    return {bank, row[ROW_W-1:SET_W]};
  endfunction

  function automatic row_t row_of(input set_t set, input tag_t tag);
    logic [SET_W+RBANK_W-1:0] spread;
    rbank_t bank;
    bank   = tag[TAG_W-1-:RBANK_W];
    spread = {bank, {SET_W{1'b0}}} >> RBANK_W;
    return {tag[ROW_W-SET_W-1:0], set ^ spread[SET_W-1:0]};
  endfunction

  function automatic rcc_line_t line_of(input rbank_t bank, input row_t row);
    rcc_line_t line;
    line.bank = bank;
    line.lrow = lrow_t'(32'(row) >> BYTE_W);
    return line;
  endfunction

  function automatic byte_idx_t byte_of(input row_t row);
    return byte_idx_t'(row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
