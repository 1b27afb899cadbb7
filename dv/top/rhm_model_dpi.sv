// Reference model imports, matching dv/model/rhm_model.h
package rhm_model_dpi;

  // Events returned by rhm_model_observe
  localparam int unsigned EV_BOUNDARY = 'h1;
  localparam int unsigned EV_DUE = 'h2;
  localparam int unsigned EV_FLIP = 'h4;
  localparam int unsigned EV_VIOLATION = 'h8;
  localparam int unsigned EV_UNDERESTIMATE = 'h10;
  localparam int unsigned EV_FAILSAFE_END = 'h20;

  // Outcomes of rhm_model_mitigated
  localparam int MIT_MATCHED = 0;
  localparam int MIT_PROACTIVE = 1;
  localparam int MIT_UNEXPECTED = 2;

  // Counter ids
  localparam int CNT_ACTS = 0;
  localparam int CNT_REFS = 1;
  localparam int CNT_EPOCHS = 2;
  localparam int CNT_DUE = 3;
  localparam int CNT_OUTSTANDING = 4;
  localparam int CNT_MATCHED = 5;
  localparam int CNT_PROACTIVE = 6;
  localparam int CNT_UNEXPECTED = 7;
  localparam int CNT_MISSING = 8;
  localparam int CNT_LATE = 9;
  localparam int CNT_CANCELLED = 10;
  localparam int CNT_VIOLATIONS = 11;
  localparam int CNT_FLIPS = 12;
  localparam int CNT_UNDERESTIMATES = 13;
  localparam int CNT_FAILSAFE_ENTRIES = 14;
  localparam int CNT_MAX_DISTURB = 15;
  localparam int CNT_REMAP_MISMATCHES = 16;
  localparam int CNT_ERRORS = 17;
  localparam int CNT_EXCUSED = 18;

  // Setup
  import "DPI-C" function int rhm_model_init(
    input int ranks,
    input int bank_groups,
    input int banks_per_group,
    input int rows_per_bank,
    input int group_rows,
    input int refs_per_window,
    input int device_radius,
    input int seed
  );
  import "DPI-C" function void rhm_model_free();
  import "DPI-C" function void rhm_model_set_table(
    input int table_base,
    input int table_rows
  );
  import "DPI-C" function void rhm_model_set_refs_per_epoch(input int refs_per_epoch);
  import "DPI-C" function void rhm_model_set_swizzle_bit(
    input int rank,
    input int phys_bit,
    input int logical_bit
  );
  import "DPI-C" function void rhm_model_set_swizzle_xor(
    input int rank,
    input int xor_mask
  );
  import "DPI-C" function void rhm_model_set_refresh_offset(
    input int rank,
    input int bg,
    input int ba,
    input int phys_row
  );
  import "DPI-C" function int rhm_model_get_refresh_offset(
    input int rank,
    input int bg,
    input int ba
  );
  import "DPI-C" function void rhm_model_set_device_threshold(input int threshold);
  import "DPI-C" function void rhm_model_set_verbose(input int max_messages);
  import "DPI-C" function void rhm_model_set_cycle(input longint cycle);
  import "DPI-C" function void rhm_model_set_cache_scrub(input int busy);

  // Thresholds
  import "DPI-C" function void rhm_model_set_reset_thresholds(
    input int t_rh,
    input int slack,
    input int t_g,
    input int n_pro,
    input int blast
  );
  import "DPI-C" function void rhm_model_set_thresholds(
    input int t_rh,
    input int slack,
    input int t_g,
    input int n_pro,
    input int blast
  );

  // Design state changes
  import "DPI-C" function void rhm_model_reset(input int asserted);
  import "DPI-C" function void rhm_model_failsafe(input int cause);
  import "DPI-C" function void rhm_model_slot_fault(
    input int rank,
    input int bg,
    input int ba
  );
  import "DPI-C" function void rhm_model_end_failsafe();
  import "DPI-C" function void rhm_model_set_enable(input int enabled);
  import "DPI-C" function void rhm_model_row_lost(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );

  import "DPI-C" function void rhm_model_careful(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function void rhm_model_careful_for(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    input int boundaries
  );
  import "DPI-C" function int rhm_model_careful_pending();
  import "DPI-C" function void rhm_model_set_lenient(input int on);
  import "DPI-C" function longint rhm_model_tolerated();

  // Commands and mitigations
  import "DPI-C" function int rhm_model_observe(
    input int cmd,
    input int src,
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function void rhm_model_dispatched(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_mitigated(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    input int count
  );
  import "DPI-C" function int rhm_model_pop_flip(
    output int rank,
    output int bg,
    output int ba,
    output int row
  );

  // Queries
  import "DPI-C" function longint rhm_model_counter(input int id);
  import "DPI-C" function int rhm_model_epoch();
  import "DPI-C" function int rhm_model_failsafe_active();
  import "DPI-C" function int rhm_model_t_h();
  import "DPI-C" function int rhm_model_due_threshold(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_estimate(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_true_count(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_is_due(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_due_slack(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_disturbance(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function int rhm_model_phys_row(
    input int rank,
    input int row
  );
  import "DPI-C" function int rhm_model_logical_row(
    input int rank,
    input int phys_row
  );

  // Remap table
  import "DPI-C" function void rhm_model_remap_move(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    input int to_rank,
    input int to_bg,
    input int to_ba,
    input int to_row
  );
  import "DPI-C" function int rhm_model_translate(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    output int to_rank,
    output int to_bg,
    output int to_ba,
    output int to_row
  );
  import "DPI-C" function int rhm_model_remap_occupant(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    output int home_rank,
    output int home_bg,
    output int home_ba,
    output int home_row
  );
  import "DPI-C" function int rhm_model_remap_check(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    input int out_rank,
    input int out_bg,
    input int out_ba,
    input int out_row
  );

  // Pointer tables
  localparam int PTR_CNT_FPT_WRITES = 0;
  localparam int PTR_CNT_RPT_WRITES = 1;
  localparam int PTR_CNT_MIGRATIONS = 2;
  localparam int PTR_CNT_ONWARD = 3;
  localparam int PTR_CNT_RETURNS = 4;
  localparam int PTR_CNT_ORDER_ERRORS = 5;

  import "DPI-C" function int rhm_model_ptr_setup(
    input int quar_base,
    input int slots
  );
  import "DPI-C" function void rhm_model_set_migrations(input int allowed);
  import "DPI-C" function void rhm_model_ptr_start(input int warm);
  import "DPI-C" function int rhm_model_ptr_open();
  import "DPI-C" function void rhm_model_ptr_forget();
  import "DPI-C" function void rhm_model_fpt_write(
    input int rank,
    input int bg,
    input int ba,
    input int row,
    input int mirror,
    input int valid,
    input int slot
  );
  import "DPI-C" function void rhm_model_rpt_write(
    input int slot,
    input int mirror,
    input int valid,
    input int home_rank,
    input int home_bg,
    input int home_ba,
    input int home_row
  );
  import "DPI-C" function int rhm_model_ptr_was_away(
    input int rank,
    input int bg,
    input int ba,
    input int row
  );
  import "DPI-C" function longint rhm_model_ptr_counter(input int id);

  // End of test
  import "DPI-C" function int rhm_model_final_check();
  import "DPI-C" function void rhm_model_summary();

endpackage
