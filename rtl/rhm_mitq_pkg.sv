// Sizes and records of the mitigation queue
package rhm_mitq_pkg;
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  // Capacity, derived in the mitigation specification from the throttle
  // window of rhm_cfg_pkg
  localparam int unsigned SEED_MAX = WINDOW_ACTS + 1;
  localparam int unsigned SEED_LIMIT = SEED_MAX - WINDOW_ACTS + 1;
  localparam int unsigned CHAIN_ROWS = 2 * BLAST_MAX + 1;
  // Metadata ACTs are not held by act_allow, so room is kept for the chains of
  // as many metadata seeds as the credits let in at once
  localparam int unsigned META_SEEDS = META_CREDITS;
  localparam int unsigned CAPACITY = (SEED_MAX + META_SEEDS) * CHAIN_ROWS + JOBS_PER_BANK;
  localparam int unsigned OVERFLOW_ENTRIES = CAPACITY - QUEUE_ENTRIES;
  // A bank takes a new metadata seed only while this many of its slots hold
  // no due row
  localparam int unsigned ROOM_SLOTS = CHAIN_ROWS;

  // Scheduler's obligation on an injection, from the DDR5-4800 timings in
  // block cycles (interface specification, Injection port). RFMab is taken as
  // no longer than tRFC1.
  localparam int unsigned DDR5_T_RP = 10;
  localparam int unsigned DDR5_T_RC = 30;
  localparam int unsigned DDR5_T_RFC = 177;
  localparam int unsigned DDR5_T_RFM = DDR5_T_RFC;
  localparam int unsigned DDR5_POSTPONE_MAX = 4;
  localparam int unsigned RFM_PER_ALERT_MAX = 4;
  localparam int unsigned SCHED_CLOSE_CYCLES = 2 * LINES_PER_ROW + DDR5_T_RP;
  localparam int unsigned SCHED_REF_CYCLES = (DDR5_POSTPONE_MAX + 1) * DDR5_T_RFC;
  localparam int unsigned SCHED_RFM_CYCLES = RFM_PER_ALERT_MAX * DDR5_T_RFM;
  localparam int unsigned SCHED_AHEAD_CYCLES =
      (2 * (INJ_CREDITS + TABLE_INJ_CREDITS) - 1) * DDR5_T_RC;
  localparam int unsigned SCHED_INJ_CYCLES =
      SCHED_CLOSE_CYCLES + SCHED_REF_CYCLES + SCHED_RFM_CYCLES + SCHED_AHEAD_CYCLES;

  // Bound on the table lane, derived in the mitigation specification. An
  // injection holds the port register for at most the scheduler's time. In
  // PRAC builds an injection in rhm_vref's register waits in rhm_prac for the
  // injection in its register and at most one RFM. After a table credit is
  // freed, its next victim waits for the holds of the injection in
  // rhm_vref's register and, in PRAC builds, of the one in rhm_prac's
  // register and one RFM ahead of each. It then holds the credit for its own
  // scheduler's time, the drain of the table queue (one take in
  // 2 NUM_CNT_SRC cycles) and the pipelines.
  localparam int unsigned PORT_HOLD_CYCLES = SCHED_INJ_CYCLES + 1;
  localparam int unsigned PRAC_AHEAD_INJ = HAS_PRAC ? 2 : 0;
  localparam int unsigned TABLE_AHEAD_INJ = HAS_PRAC ? 2 * PRAC_AHEAD_INJ : 1;
  localparam int unsigned TABLE_DRAIN_CYCLES = 2 * NUM_CNT_SRC * EVT_FIFO_DEPTH;
  localparam int unsigned TABLE_VICTIM_CYCLES =
      TABLE_AHEAD_INJ * PORT_HOLD_CYCLES + SCHED_INJ_CYCLES + TABLE_DRAIN_CYCLES + 8;
  localparam int unsigned TABLE_JOB_CYCLES =
      16 + (TABLE_JOB_SLOTS * 2 * BLAST_MAX / TABLE_INJ_CREDITS) * TABLE_VICTIM_CYCLES;
  localparam int unsigned TABLE_PROGRESS_CYCLES =
      ((NUM_BANKS + TABLE_JOB_SLOTS - 1) / TABLE_JOB_SLOTS + 1) * TABLE_JOB_CYCLES;

  // Field widths
  localparam int unsigned INDEX_W = $clog2(CAPACITY);
  localparam int unsigned AGE_W = 8;
  localparam int unsigned ACC_W = 8;
  localparam int unsigned LIMIT_W = 11;
  localparam int unsigned JOBS_W = $clog2(JOBS_PER_BANK + 1);
  localparam int unsigned KEY_W = 1 + COUNT_W + AGE_W;

  typedef logic [INDEX_W-1:0] slot_index_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [JOBS_W-1:0] jobs_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;

  // One slot of a bank
  typedef struct packed {
    logic   valid;
    logic   due;
    row_t   row;
    count_t count;
    epoch_t epoch;
    logic   table_row;
    logic   exact;
    age_t   age;
  } slot_entry_t;

  // Fields of a slot kept in RAM, the flags are flops
  typedef struct packed {
    row_t   row;
    count_t count;
    epoch_t epoch;
    age_t   age;
  } slot_fields_t;

  // Registered summary of a bank: its highest slot
  typedef struct packed {
    logic        valid;
    logic        due;
    slot_index_t slot;
    row_t        row;
    count_t      count;
    epoch_t      epoch;
    logic        table_row;
    logic        exact;
  } summary_t;

  // Count event in the intake registers
  typedef struct packed {
    bank_t  bank;
    row_t   row;
    count_t count;
    epoch_t epoch;
    logic   table_row;
    logic   exact;
    count_t threshold;
    acc_t   floor;
  } stage_evt_t;

  // Dispatched slot, removed by the update pipeline
  typedef struct packed {
    bank_t       bank;
    slot_index_t slot;
    row_t        row;
    count_t      count;
    epoch_t      epoch;
  } removal_t;

endpackage
