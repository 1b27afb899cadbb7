// Rumba-RHM sizes and build options
//
// One of four named configurations is chosen at compile time with a define
// (RHM_CFG_REDUCED, RHM_CFG_FORMAL or RHM_CFG_FORMAL_QUAR, full otherwise).
// The queue proofs add RHM_CFG_FORMAL_QUEUE to RHM_CFG_FORMAL.
// RHM_CFG_LAYOUT, given with RHM_CFG_REDUCED for make pnr only, changes no
// size here but the choice of RAM macros (rhm_ram_pkg).
// The build options default from RHM_NO_QUAR and RHM_NO_PRAC and become
// rhm_top parameters.
package rhm_cfg_pkg;

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // Configuration selection
`ifdef RHM_CFG_FORMAL
  localparam string CFG_NAME = "formal";
  localparam int unsigned NUM_RANKS = 1;
  localparam int unsigned BANK_GROUPS = 1;
  localparam int unsigned BANKS_PER_GROUP = 1;
  localparam int unsigned ROWS_PER_BANK = 8;
  localparam int unsigned GROUP_ROWS = 4;
  localparam int unsigned RCC_ENTRIES_PER_RANK = 4;
  localparam int unsigned RCC_WAYS = 2;
  localparam int unsigned MISS_ENTRIES = 2;
  localparam int unsigned QUAR_ROWS_PER_HALF = 1;
  localparam int unsigned TABLE_GROUPS = 1;
  localparam int unsigned EVT_FIFO_DEPTH = 16;
`elsif RHM_CFG_FORMAL_QUAR
  // The quarantine does not fit in the formal size. A slot's low bits name
  // its bank, so every bank index must name a bank, and a pointer line's
  // mirror lies in the other rank. The drain scans whole RPT lines, so a half
  // has as many rows as a line has entries. Lines of two entries keep the
  // proof's data paths narrow. The table rows hold the five count and pointer
  // rows, which leaves 4 home rows in each bank.
  localparam string CFG_NAME = "formal_quar";
  localparam int unsigned NUM_RANKS = 2;
  localparam int unsigned BANK_GROUPS = 2;
  localparam int unsigned BANKS_PER_GROUP = 2;
  localparam int unsigned ROWS_PER_BANK = 16;
  localparam int unsigned GROUP_ROWS = 4;
  localparam int unsigned RCC_ENTRIES_PER_RANK = 4;
  localparam int unsigned RCC_WAYS = 2;
  localparam int unsigned MISS_ENTRIES = 4;
  localparam int unsigned QUAR_ROWS_PER_HALF = 2;
  localparam int unsigned TABLE_GROUPS = 2;
  localparam int unsigned EVT_FIFO_DEPTH = 32;
`elsif RHM_CFG_REDUCED
  localparam string CFG_NAME = "reduced";
  localparam int unsigned NUM_RANKS = 2;
  localparam int unsigned BANK_GROUPS = 2;
  localparam int unsigned BANKS_PER_GROUP = 2;
  localparam int unsigned ROWS_PER_BANK = 8192;
  localparam int unsigned GROUP_ROWS = 128;
  localparam int unsigned RCC_ENTRIES_PER_RANK = 256;
  localparam int unsigned RCC_WAYS = 8;
  localparam int unsigned MISS_ENTRIES = 16;
  localparam int unsigned QUAR_ROWS_PER_HALF = 32;
  localparam int unsigned TABLE_GROUPS = 1;
  localparam int unsigned EVT_FIFO_DEPTH = 32;
`else
  localparam string CFG_NAME = "full";
  localparam int unsigned NUM_RANKS = 2;
  localparam int unsigned BANK_GROUPS = 8;
  localparam int unsigned BANKS_PER_GROUP = 4;
  localparam int unsigned ROWS_PER_BANK = 131072;
  localparam int unsigned GROUP_ROWS = 128;
  localparam int unsigned RCC_ENTRIES_PER_RANK = 4096;
  localparam int unsigned RCC_WAYS = 8;
  localparam int unsigned MISS_ENTRIES = 32;
  localparam int unsigned QUAR_ROWS_PER_HALF = 640;
  localparam int unsigned TABLE_GROUPS = 2;
  localparam int unsigned EVT_FIFO_DEPTH = 32;
`endif

  // Queue proofs only: 4-bit counts, 2-bit epochs, 11 slots a bank and 3 job
  // ids, which keeps a proof of 18 cycles within minutes. The harness sends no
  // ACT, so the throttle window and metadata seeds that size the slots are
  // outside its proof, and a trace of at most 6 events never fills them.
`ifdef RHM_CFG_FORMAL_QUEUE
  localparam bit FORMAL_QUEUE = 1'b1;
`else
  localparam bit FORMAL_QUEUE = 1'b0;
`endif

  // Build options
`ifdef RHM_NO_QUAR
  localparam bit HAS_QUAR = 1'b0;
`else
  localparam bit HAS_QUAR = 1'b1;
`endif
`ifdef RHM_NO_PRAC
  localparam bit HAS_PRAC = 1'b0;
`else
  localparam bit HAS_PRAC = 1'b1;
`endif

  // Geometry
  localparam int unsigned BANKS_PER_RANK = BANK_GROUPS * BANKS_PER_GROUP;
  localparam int unsigned NUM_BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned RANK_W = clog2_min1(NUM_RANKS);
  localparam int unsigned BG_W = clog2_min1(BANK_GROUPS);
  localparam int unsigned BA_W = clog2_min1(BANKS_PER_GROUP);
  localparam int unsigned ROW_W = $clog2(ROWS_PER_BANK);
  localparam int unsigned RBANK_W = BG_W + BA_W;
  localparam int unsigned BANK_W = RANK_W + RBANK_W;

  // Lines and columns
  localparam int unsigned ROW_BYTES = 8192;
`ifdef RHM_CFG_FORMAL_QUAR
  localparam int unsigned LINE_BYTES = 8;
`else
  localparam int unsigned LINE_BYTES = 64;
`endif
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINES_PER_ROW = ROW_BYTES / LINE_BYTES;
  localparam int unsigned COL_W = $clog2(LINES_PER_ROW);

  // Counts
  localparam int unsigned COUNT_W = FORMAL_QUEUE ? 4 : 8;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned T_RH_W = 9;
  localparam int unsigned SLACK_W = 8;
  localparam int unsigned EPOCH_W = FORMAL_QUEUE ? 2 : 8;
  localparam int unsigned T_RH_MIN = 128;
  localparam int unsigned T_RH_MAX = 510;
  localparam int unsigned T_RH_DEFAULT = 500;
  localparam int unsigned T_G_DEFAULT = 200;
  localparam int unsigned BLAST_MAX = 2;
  localparam int unsigned SLACK_DEFAULT = 10;

  // Groups and the group-count table
  localparam int unsigned GROUP_W = $clog2(GROUP_ROWS);
  localparam int unsigned GROUPS_PER_BANK = ROWS_PER_BANK / GROUP_ROWS;
  localparam int unsigned GROUPS_PER_RANK = GROUPS_PER_BANK * BANKS_PER_RANK;
  localparam int unsigned NUM_GROUPS = GROUPS_PER_RANK * NUM_RANKS;
  localparam int unsigned GROUP_IDX_W = clog2_min1(GROUPS_PER_RANK);

  // Row-count table in DRAM: one count per row, packed into lines
  localparam int unsigned RCT_ROWS_PER_LINE = LINE_BITS / COUNT_W;
  localparam int unsigned GROUP_LINES = (GROUP_ROWS >= RCT_ROWS_PER_LINE) ?
      GROUP_ROWS / RCT_ROWS_PER_LINE : 1;
  localparam int unsigned RCT_DRAM_ROWS = (ROWS_PER_BANK * COUNT_W / 8 + ROW_BYTES - 1) / ROW_BYTES;

  // Row-count cache
  localparam int unsigned RCC_SETS = RCC_ENTRIES_PER_RANK / RCC_WAYS;
  localparam int unsigned RCC_SET_W = clog2_min1(RCC_SETS);
  localparam int unsigned RCC_WAY_W = clog2_min1(RCC_WAYS);
  localparam int unsigned MISS_W = clog2_min1(MISS_ENTRIES);

  // Reserved region at the top of every bank: quarantine halves below the table groups
  localparam int unsigned TABLE_ROWS = TABLE_GROUPS * GROUP_ROWS;
  localparam int unsigned TABLE_COUNTERS = TABLE_ROWS * NUM_BANKS;
  localparam int unsigned TABLE_IDX_W = clog2_min1(TABLE_ROWS);
  // Rows outside the table region that a table row's refresh can reach, per
  // bank: BLAST_MAX physical rows on each side of the table's physical block
  localparam int unsigned NEIGHBOR_ROWS = 2 * BLAST_MAX;
  localparam int unsigned PTR_BYTES = 4;
  localparam int unsigned SLOTS_PER_HALF = QUAR_ROWS_PER_HALF * NUM_BANKS;
  // At least one slot-row bit above the bank bits, also in the formal size
  localparam int unsigned SLOT_W = (clog2_min1(2 * SLOTS_PER_HALF) > BANK_W) ?
      clog2_min1(2 * SLOTS_PER_HALF) : BANK_W + 1;
  localparam int unsigned FPT_DRAM_ROWS = (ROWS_PER_BANK * PTR_BYTES + ROW_BYTES - 1) / ROW_BYTES;
  localparam int unsigned RPT_DRAM_ROWS =
      (2 * SLOTS_PER_HALF * PTR_BYTES + NUM_BANKS * ROW_BYTES - 1) / (NUM_BANKS * ROW_BYTES);
  localparam int unsigned RCT_ROW_OFFSET = 0;
  localparam int unsigned FPT_ROW_OFFSET = RCT_ROW_OFFSET + RCT_DRAM_ROWS;
  localparam int unsigned FPT_MIRROR_ROW_OFFSET = FPT_ROW_OFFSET + FPT_DRAM_ROWS;
  localparam int unsigned RPT_ROW_OFFSET = FPT_MIRROR_ROW_OFFSET + FPT_DRAM_ROWS;
  localparam int unsigned RPT_MIRROR_ROW_OFFSET = RPT_ROW_OFFSET + RPT_DRAM_ROWS;
  localparam int unsigned TABLE_ROWS_USED = RPT_MIRROR_ROW_OFFSET + RPT_DRAM_ROWS;
  localparam int unsigned REGION_ROWS = TABLE_ROWS + 2 * QUAR_ROWS_PER_HALF;
  localparam int unsigned TABLE_BASE_DEFAULT = ROWS_PER_BANK - TABLE_ROWS;
  localparam int unsigned QUAR_BASE_DEFAULT = TABLE_BASE_DEFAULT - 2 * QUAR_ROWS_PER_HALF;

  // Pointer-table entries: 4 bytes, 16 to a line, 2,048 to a DRAM row
  localparam int unsigned PTR_PER_LINE = LINE_BYTES / PTR_BYTES;
  localparam int unsigned PTR_PER_LINE_W = $clog2(PTR_PER_LINE);
  localparam int unsigned PTR_PER_ROW_W = $clog2(ROW_BYTES / PTR_BYTES);
  localparam int unsigned SLOT_ROWS = 2 * QUAR_ROWS_PER_HALF;

  // PRAC counters and windows
  localparam int unsigned RAA_W = 10;
  localparam int unsigned RAAIMT_DEFAULT = 32;
  localparam int unsigned RAAMMT_DEFAULT = 96;
  localparam int unsigned PRO_LEVEL_DEFAULT = 24;
  localparam int unsigned ALERT_WINDOW_DEFAULT = 102;
  localparam int unsigned ALERT_STUCK_DEFAULT = 4096;
  localparam int unsigned FIXED_INTERVAL_DEFAULT = 2340;

  // Interface widths
  localparam int unsigned REQ_TAG_W = 8;
  localparam int unsigned META_TAG_W = 6;
  localparam int unsigned META_TAGS = 1 << META_TAG_W;
  localparam int unsigned META_CTAG_W = 6;
  localparam int unsigned NUM_META_CLIENTS = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Pipeline depths in cycles after a command is seen on obs_q. An ACT is
  // counted in the epoch of the cycle EPOCH_LATENCY after it is seen, which
  // the tracker reaches GCT_EPOCH_DELAY cycles before its counting cycle.
  localparam int unsigned EPOCH_LATENCY = 2;
  localparam int unsigned GCT_COUNT_LATENCY = 2;
  localparam int unsigned GCT_EPOCH_DELAY = GCT_COUNT_LATENCY - EPOCH_LATENCY;

  // Scheduler reaction latency and mitigation bounds
  localparam int unsigned L_ALLOW = 2;
  localparam int unsigned QUEUE_ENTRIES = 5;
  localparam int unsigned JOBS_PER_BANK = 1;
  localparam int unsigned JOB_SLOTS = FORMAL_QUEUE ? 2 : 8;
  // Jobs of table rows have ids of their own above JOB_SLOTS, one job in
  // flight per bank, so that they never wait for an id held by a job whose
  // refreshes wait on the row-count cache
  localparam int unsigned TABLE_JOB_SLOTS = FORMAL_QUEUE ? 1 : 4;
  localparam int unsigned TABLE_JOBS_PER_BANK = 1;
  localparam int unsigned ALL_JOB_SLOTS = JOB_SLOTS + TABLE_JOB_SLOTS;
  localparam int unsigned JOB_ID_W = clog2_min1(ALL_JOB_SLOTS);
  localparam int unsigned UNRES_W = 6;

  // Throttle window, as derived in the mitigation specification: ACTs seen in
  // the cycles from the last registered U to the last demand ACT that a hold
  // cannot stop. A stage on that path widens it and raises SLACK_MIN.
  localparam int unsigned OBS_STAGES = 1;
  localparam int unsigned UNRES_STAGES = 2;
  localparam int unsigned ALLOW_STAGES = 1;
  localparam int unsigned ACT_SPACING = FORMAL_QUEUE ? 6 : 2;
  localparam int unsigned WINDOW_CYCLES = UNRES_STAGES + ALLOW_STAGES + L_ALLOW + OBS_STAGES;
  localparam int unsigned WINDOW_ACTS = (WINDOW_CYCLES + ACT_SPACING - 1) / ACT_SPACING;

  // A migration read counts twice with PRAC, which can suspend its row burst
  localparam int unsigned MIGRATION_ACTS = HAS_QUAR ? (HAS_PRAC ? 2 : 1) : 0;

  // Least slack at blast radius 2 with the throttle limit at 1, and never
  // below 8 in any build
  localparam int unsigned SLACK_BOUND = WINDOW_ACTS + 2 * BLAST_MAX + MIGRATION_ACTS;
  localparam int unsigned SLACK_MIN = (SLACK_BOUND > 8) ? SLACK_BOUND : 8;

  // Tracker event FIFO reserve: own ACT sources and the demand ACTs let through
  // while act_allow falls (register stage, L_ALLOW, one cycle of margin).
  // Injections reserve twice their credits, because the scheduler still
  // performs those it accepted before a block reset, outside the credits that
  // rhm_vref counts after it.
  localparam int unsigned META_CREDITS = FORMAL_QUEUE ? 0 : 4;
  localparam int unsigned INJ_CREDITS = 4;
  localparam int unsigned INJ_RESERVE = 2 * INJ_CREDITS;
  localparam int unsigned LATENCY_RESERVE = 2 + L_ALLOW + 1;
  localparam int unsigned EVT_FIFO_WATERMARK =
      EVT_FIFO_DEPTH - META_CREDITS - INJ_RESERVE - LATENCY_RESERVE;
  // The table queue carries the exact rows. Refreshes of table rows run on
  // their own credits and reach only exact rows, so this queue alone also
  // reserves twice those credits, and its watermark is lower by that much.
  localparam int unsigned TABLE_INJ_CREDITS = 2;
  localparam int unsigned TABLE_INJ_RESERVE = 2 * TABLE_INJ_CREDITS;
  localparam int unsigned TABLE_FIFO_WATERMARK = EVT_FIFO_WATERMARK - TABLE_INJ_RESERVE;
  localparam int unsigned EVT_CNT_W = $clog2(EVT_FIFO_DEPTH + 1);

  // Metadata ACTs that a table row can take after its due without the due
  // query's hold: a request per credit granted before the query covers the
  // row, and one per client granted on an answer from before that. A table
  // row is due this many ACTs below t_h. The queue proofs have no metadata
  // port.
  localparam int unsigned META_EARLY_ACTS = FORMAL_QUEUE ? 0 : META_CREDITS + NUM_META_CLIENTS;

  // Refresh
  localparam int unsigned REFS_PER_EPOCH_DEFAULT = 8192;
  localparam int unsigned REF_CNT_W = 15;
  localparam int unsigned TREFI_DEFAULT = 2340;
  localparam int unsigned TREFI_W = 16;

endpackage
