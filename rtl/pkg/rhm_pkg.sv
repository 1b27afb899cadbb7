// Rumba-RHM types shared between units and at the ports
package rhm_pkg;

  import rhm_cfg_pkg::*;

  // Addresses
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [BG_W-1:0] bg_t;
  typedef logic [BA_W-1:0] ba_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [RBANK_W-1:0] rbank_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [JOB_ID_W-1:0] job_id_t;
  typedef logic [UNRES_W-1:0] unres_t;
  typedef logic [EVT_CNT_W-1:0] evt_cnt_t;
  typedef logic [ALL_JOB_SLOTS-1:0] job_mask_t;

  // Global bank index is {rank, bank group, bank}
  typedef struct packed {
    rank_t rank;
    bg_t bg;
    ba_t ba;
  } bank_addr_t;

  typedef struct packed {
    rank_t rank;
    bg_t bg;
    ba_t ba;
    row_t row;
  } row_addr_t;

  // Request path
  typedef struct packed {
    rank_t rank;
    bg_t bg;
    ba_t ba;
    row_t row;
    col_t col;
    logic [REQ_TAG_W-1:0] tag;
    logic write;
  } req_t;

  typedef struct packed {
    rank_t rank;
    bg_t bg;
    ba_t ba;
    row_t row;
    col_t col;
    logic [REQ_TAG_W-1:0] tag;
    logic write;
    logic error;
  } req_out_t;

  // Observed command stream
  typedef enum logic [3:0] {
    CMD_ACT = 4'd0,
    CMD_PRE = 4'd1,
    CMD_PREAB = 4'd2,
    CMD_REFAB = 4'd3,
    CMD_REFSB = 4'd4,
    CMD_RFMAB = 4'd5,
    CMD_RFMSB = 4'd6,
    CMD_SRE = 4'd7,
    CMD_SRX = 4'd8,
    CMD_PDE = 4'd9,
    CMD_PDX = 4'd10
  } cmd_e;

  typedef enum logic [1:0] {
    SRC_DEMAND = 2'd0,
    SRC_META = 2'd1,
    SRC_INJECT = 2'd2
  } src_e;

  typedef struct packed {
    cmd_e cmd;
    src_e src;
    rank_t rank;
    bg_t bg;
    ba_t ba;
    row_t row;
  } obs_t;

  // Injection port
  typedef enum logic [1:0] {
    INJ_REF_ROW = 2'd0,
    INJ_RFMAB = 2'd1,
    INJ_RFMSB = 2'd2
  } inj_kind_e;

  typedef struct packed {
    inj_kind_e kind;
    rank_t rank;
    bg_t bg;
    ba_t ba;
    row_t row;
  } inj_t;

  // Metadata port
  typedef enum logic [0:0] {
    META_RD = 1'b0,
    META_WR = 1'b1
  } meta_op_e;

  typedef enum logic [1:0] {
    BURST_NONE = 2'd0,
    BURST_FIRST = 2'd1,
    BURST_NEXT = 2'd2,
    BURST_LAST = 2'd3
  } burst_e;

  typedef struct packed {
    rank_t rank;
    bg_t bg;
    ba_t ba;
    row_t row;
    col_t col;
  } line_addr_t;

  typedef struct packed {
    meta_op_e op;
    line_addr_t addr;
    logic [LINE_BITS-1:0] data;
    logic [LINE_BYTES-1:0] mask;
    logic poison;
    burst_e burst;
    logic [META_TAG_W-1:0] tag;
  } meta_req_t;

  typedef enum logic [1:0] {
    RSP_OK = 2'd0,
    RSP_CORRECTED = 2'd1,
    RSP_UNCORR = 2'd2,
    RSP_POISONED = 2'd3
  } rsp_status_e;

  typedef struct packed {
    logic [META_TAG_W-1:0] tag;
    logic [LINE_BITS-1:0] data;
    rsp_status_e status;
  } meta_rsp_t;

  // Metadata clients of rhm_meta
  typedef enum logic [1:0] {
    CLIENT_RCC = 2'd0,
    CLIENT_WALK = 2'd1,
    CLIENT_COPY = 2'd2,
    CLIENT_INIT = 2'd3
  } meta_client_e;

  typedef struct packed {
    meta_op_e op;
    line_addr_t addr;
    logic [LINE_BITS-1:0] data;
    logic [LINE_BYTES-1:0] mask;
    logic poison;
    burst_e burst;
    logic [META_CTAG_W-1:0] ctag;
  } meta_creq_t;

  typedef enum logic [2:0] {
    CRSP_OK = 3'd0,
    CRSP_CORRECTED = 3'd1,
    CRSP_UNCORR = 3'd2,
    CRSP_POISONED = 3'd3,
    CRSP_TIMEOUT = 3'd4,
    CRSP_REFUSED = 3'd5
  } crsp_status_e;

  typedef struct packed {
    logic [META_CTAG_W-1:0] ctag;
    logic [LINE_BITS-1:0] data;
    crsp_status_e status;
  } meta_crsp_t;

  // Tracker: GCT to RCC, one stream per rank
  typedef enum logic [0:0] {
    RCC_INC = 1'b0,
    RCC_INIT = 1'b1
  } rcc_op_e;

  typedef struct packed {
    rcc_op_e op;
    rbank_t bank;
    row_t row;
    count_t init_value;
    logic epoch_bit;
  } rcc_op_t;

  // Count event to the mitigation queue. Table rows and their neighbors are
  // counted exactly by the tracker; table_row marks the table rows alone. An
  // event acknowledges, by job id, the decrements of its epoch that its count
  // includes, and ack_only marks an acknowledgement that reports no count.
  typedef struct packed {
    bank_t bank;
    row_t row;
    count_t count;
    epoch_t epoch;
    logic table_row;
    logic exact;
    job_mask_t ack;
    logic ack_only;
  } cnt_evt_t;

  // Decrement from dispatch back to the tracker
  typedef struct packed {
    job_id_t id;
    bank_t bank;
    row_t row;
    count_t amount;
    epoch_t epoch;
  } dec_t;

  // Mitigation job
  typedef enum logic [0:0] {
    MIT_VREF = 1'b0,
    MIT_QUAR = 1'b1
  } mit_kind_e;

  typedef struct packed {
    job_id_t id;
    bank_t bank;
    row_t row;
    count_t count;
    epoch_t epoch;
    mit_kind_e kind;
    logic proactive;
    logic table_row;
  } mit_job_t;

  // Epoch and fail-safe state, broadcast by rhm_epoch
  typedef struct packed {
    epoch_t epoch;
    logic boundary;
    logic failsafe;
    logic failsafe_entry;
    logic [NUM_RANKS-1:0] self_refresh;
    logic [NUM_RANKS-1:0] power_down;
  } epoch_info_t;

  // Active thresholds, applied at an epoch boundary
  typedef struct packed {
    logic [T_RH_W-1:0] t_rh;
    logic [SLACK_W-1:0] slack;
    count_t t_h;
    count_t t_g;
    count_t n_pro;
    logic blast2;
  } thr_t;

  // Per-rank row swizzle: physical = permute(logical) ^ xor_mask
  typedef logic [$clog2(ROW_W)-1:0] bit_idx_t;

  typedef struct packed {
    bit_idx_t [ROW_W-1:0] perm;
    row_t xor_mask;
  } swizzle_t;

  // Bit selects index a row padded with zeros to 2^n bits, so that a bit
  // index past ROW_W reads 0 rather than an undefined bit
  typedef logic [2**$bits(bit_idx_t)-1:0] padded_row_t;

  function automatic row_t swizzle_to_physical(input row_t logical, input swizzle_t swizzle);
    padded_row_t padded;
    row_t physical;
    padded = padded_row_t'(logical);
    for (int bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
      physical[bit_pos] = padded[swizzle.perm[bit_pos]];
    end
    return physical ^ swizzle.xor_mask;
  endfunction

  // The inverse permutation gives, for logical bit i, its physical bit
  function automatic row_t swizzle_to_logical(input row_t physical, input row_t xor_mask,
                                              input bit_idx_t [ROW_W-1:0] inverse);
    row_t unmasked;
    padded_row_t padded;
    row_t logical;
    unmasked = physical ^ xor_mask;
    padded = padded_row_t'(unmasked);
    for (int bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
      logical[bit_pos] = padded[inverse[bit_pos]];
    end
    return logical;
  endfunction

  // Static configuration, writable only while the block is disabled
  typedef struct packed {
    logic enable;
    logic fgr;
    logic [REF_CNT_W-1:0] refs_per_epoch;
    logic [TREFI_W-1:0] trefi;
    logic [3:0] postpone_max;
    logic [15:0] meta_timeout;
    row_t table_base;
    row_t quar_base;
    swizzle_t [NUM_RANKS-1:0] swizzle;
  } static_cfg_t;

  // Quarantine and remap configuration, static while the block is enabled
  typedef struct packed {
    logic enable;
    logic warm;
    logic [31:0] key_seed;
  } quar_cfg_t;

  // PRAC and RFM configuration, static while the block is enabled
  typedef logic [RAA_W-1:0] raa_t;

  typedef enum logic [1:0] {
    RFM_PER_ALERT_1 = 2'd0,
    RFM_PER_ALERT_2 = 2'd1,
    RFM_PER_ALERT_4 = 2'd2
  } rfm_per_alert_e;

  typedef struct packed {
    logic alert_en;
    logic raa_en;
    logic pro_en;
    logic fixed_en;
    rfm_per_alert_e rfm_per_alert;
    logic [7:0] alert_window;
    logic [15:0] alert_stuck;
    raa_t raaimt;
    raa_t raammt;
    raa_t pro_level;
    logic [15:0] fixed_interval;
  } prac_cfg_t;

  // Quarantine slots: slot s lives in bank s mod NUM_BANKS at row
  // quar_base + s / NUM_BANKS, so half 1 starts at SLOTS_PER_HALF
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W-BANK_W-1:0] slot_row_t;

  // Pointer-table entries, 32 bits each
  typedef struct packed {
    logic valid;
    logic [31-SLOT_W-1:0] unused;
    slot_t slot;
  } fpt_entry_t;

  typedef struct packed {
    logic valid;
    logic [31-BANK_W-ROW_W-1:0] unused;
    row_addr_t home;
  } rpt_entry_t;

  // rhm_quar to rhm_remap: pointer-cache and filter writes of a move
  typedef enum logic [1:0] {
    INSTALL_MOVE = 2'd0,
    INSTALL_RETURN = 2'd1,
    INSTALL_FILTER = 2'd2
  } install_e;

  typedef struct packed {
    install_e kind;
    row_addr_t row;
    slot_t slot;
  } install_t;

  // rhm_remap to rhm_quar: a pointer line that read bad while its other copy read good
  typedef struct packed {
    line_addr_t bad_line;
    line_addr_t good_line;
  } ptr_repair_t;

  // Loss of tracker state that cannot be bounded locally
  typedef enum logic [2:0] {
    LOSS_GCT = 3'd0,
    LOSS_RCC = 3'd1,
    LOSS_MITQ = 3'd2,
    LOSS_EPOCH = 3'd3,
    LOSS_PTR = 3'd4
  } loss_e;
  localparam int unsigned NUM_LOSS = 5;
  typedef logic [NUM_LOSS-1:0] loss_vec_t;

  // Error events, one pulse bit each
  typedef enum logic [3:0] {
    ERR_GCT_PARITY = 4'd0,
    ERR_RCC_PARITY = 4'd1,
    ERR_MITQ_PARITY = 4'd2,
    ERR_RCT_LINE = 4'd3,
    ERR_META_REGION = 4'd4,
    ERR_META_TAG = 4'd5,
    ERR_META_TIMEOUT = 4'd6,
    ERR_REF_POSTPONE = 4'd7,
    ERR_EVT_OVERFLOW = 4'd8,
    ERR_PTR_FATAL = 4'd9,
    ERR_ALERT_STUCK = 4'd10,
    ERR_FAILSAFE = 4'd11
  } err_e;
  localparam int unsigned NUM_ERR = 12;
  typedef logic [NUM_ERR-1:0] err_vec_t;

  // Statistics, one pulse bit each
  typedef enum logic [4:0] {
    STAT_ACT = 5'd0,
    STAT_HOT_GROUP = 5'd1,
    STAT_RCC_HIT = 5'd2,
    STAT_RCC_MISS = 5'd3,
    STAT_MIT_VREF = 5'd4,
    STAT_MIT_PRO = 5'd5,
    STAT_MIT_QUAR = 5'd6,
    STAT_MIGRATE = 5'd7,
    STAT_RETURN = 5'd8,
    STAT_BLOOM_NEG = 5'd9,
    STAT_PCACHE_HIT = 5'd10,
    STAT_PCACHE_MISS = 5'd11,
    STAT_ALERT = 5'd12,
    STAT_RFM_ALERT = 5'd13,
    STAT_RFM_RAA = 5'd14,
    STAT_RFM_PRO = 5'd15,
    STAT_RFM_FIXED = 5'd16,
    STAT_THROTTLE = 5'd17,
    STAT_RSP_OK = 5'd18,
    STAT_RSP_CORRECTED = 5'd19,
    STAT_RSP_UNCORR = 5'd20,
    STAT_RSP_POISONED = 5'd21,
    STAT_FAILSAFE = 5'd22,
    STAT_EPOCH = 5'd23,
    STAT_WALK = 5'd24,
    STAT_BLOOM_POS = 5'd25,
    STAT_PTR_REPAIR = 5'd26,
    STAT_QUAR_REFUSED = 5'd27,
    STAT_RAM_CORRECTED = 5'd28,
    STAT_LOSS_LOCAL = 5'd29
  } stat_e;
  localparam int unsigned NUM_STAT = 30;
  typedef logic [NUM_STAT-1:0] stat_vec_t;

  // Hot-row event log
  typedef enum logic [2:0] {
    LOG_MIT_VREF = 3'd0,
    LOG_MIT_PRO = 3'd1,
    LOG_MIT_QUAR = 3'd2,
    LOG_ERROR = 3'd3,
    LOG_FAILSAFE = 3'd4
  } log_kind_e;

  typedef struct packed {
    log_kind_e kind;
    bank_t bank;
    row_t row;
    count_t count;
  } log_evt_t;

  // RAM error injection through the registers. A unit hands its wrappers
  // {multi[class], single[class], bit_pos} of its own class.
  typedef enum logic [2:0] {
    RAMI_GCT = 3'd0,
    RAMI_TABLE = 3'd1,
    RAMI_RCC = 3'd2,
    RAMI_BLOOM = 3'd3,
    RAMI_PCACHE = 3'd4,
    RAMI_COPY = 3'd5,
    RAMI_SEEN = 3'd6
  } ram_class_e;
  localparam int unsigned NUM_RAM_CLASS = 7;

  typedef struct packed {
    logic [7:0]               bit_pos;
    logic [NUM_RAM_CLASS-1:0] single;
    logic [NUM_RAM_CLASS-1:0] multi;
  } ram_inject_t;

  // Count-event sources of rhm_mitq: per rank, the table counters then the RCC
  localparam int unsigned NUM_CNT_SRC = 2 * NUM_RANKS;
  localparam int unsigned CNT_SRC_TABLE = 0;
  localparam int unsigned CNT_SRC_RCC = 1;

  // Bank index helpers
  function automatic bank_t bank_of(input rank_t rank, input bg_t bg, input ba_t ba);
    bank_addr_t addr;
    addr.rank = rank;
    addr.bg = bg;
    addr.ba = ba;
    return bank_t'(addr);
  endfunction

  // The mirror of a pointer line lives in the bank with the top index bit flipped
  function automatic bank_t partner_bank(input bank_t bank);
    return bank ^ bank_t'(1 << (BANK_W - 1));
  endfunction

  // Location of a quarantine slot
  function automatic row_addr_t slot_location(input slot_t slot, input row_t quar_base);
    row_t row;
    row = quar_base + row_t'(slot_row_t'(slot >> BANK_W));
    return row_addr_t'({bank_t'(slot), row});
  endfunction

  // Line of FPT[home], primary or mirror copy; the entry is home row bits
  // PTR_PER_LINE_W-1:0 of that line
  function automatic line_addr_t fpt_line(input bank_t bank, input row_t home_row,
                                          input logic mirror, input row_t table_base);
    bank_t line_bank;
    row_t row;
    line_bank = mirror ? partner_bank(bank) : bank;
    row = table_base + row_t'(mirror ? FPT_MIRROR_ROW_OFFSET : FPT_ROW_OFFSET) +
        row_t'({{PTR_PER_ROW_W{1'b0}}, home_row} >> PTR_PER_ROW_W);
    return line_addr_t'({line_bank, row, col_t'({{COL_W{1'b0}}, home_row} >> PTR_PER_LINE_W)});
  endfunction

  // Line of RPT[slot], primary or mirror copy; the entry is slot bits
  // BANK_W+PTR_PER_LINE_W-1:BANK_W of that line. A bank holds at most 2,048
  // slots, so RPT takes one DRAM row per bank.
  function automatic line_addr_t rpt_line(input slot_t slot, input logic mirror,
                                          input row_t table_base);
    bank_t line_bank;
    row_t row;
    line_bank = mirror ? partner_bank(bank_t'(slot)) : bank_t'(slot);
    row = table_base + row_t'(mirror ? RPT_MIRROR_ROW_OFFSET : RPT_ROW_OFFSET);
    return line_addr_t'({line_bank, row, col_t'({{COL_W{1'b0}}, slot} >> (BANK_W + PTR_PER_LINE_W))});
  endfunction

endpackage
