// Reference model: its C unit test, then a smoke test of every DPI-C import kind
module rhm_model_tb;
  import rhm_model_dpi::*;

  import "DPI-C" function int rhm_model_unit_test();
  import "DPI-C" function int rhm_model_review_cases();

  int errors;
  int events;
  int rank;
  int bg;
  int ba;
  int row;

  initial begin
    errors = $test$plusargs("review") ? rhm_model_review_cases() : rhm_model_unit_test();

    // 242 ACTs of row 9 make it due at T_H = 500 / 2 - 8
    if (rhm_model_init(1, 1, 1, 1024, 128, 8, 1, 1) != 0) errors++;
    rhm_model_set_verbose(0);
    rhm_model_set_reset_thresholds(500, 8, 200, 0, 1);
    rhm_model_set_cycle(64'd5);
    events = 0;
    for (int i = 0; i < 242; i++) events |= rhm_model_observe(0, 0, 0, 0, 0, 9);
    if ((events & EV_DUE) == 0) errors++;
    if (rhm_model_estimate(0, 0, 0, 9) != 242) errors++;
    if (rhm_model_disturbance(0, 0, 0, 10) != 242) errors++;

    // Victim refresh, then the report
    void'(rhm_model_observe(0, 2, 0, 0, 0, 8));
    void'(rhm_model_observe(0, 2, 0, 0, 0, 10));
    if (rhm_model_mitigated(0, 0, 0, 9, 242) != MIT_MATCHED) errors++;
    if (rhm_model_counter(CNT_MATCHED) != 64'd1) errors++;
    if (rhm_model_pop_flip(rank, bg, ba, row) != 0) errors++;

    // Remap table
    rhm_model_remap_move(0, 0, 0, 5, 0, 0, 0, 900);
    if (rhm_model_translate(0, 0, 0, 5, rank, bg, ba, row) != 1) errors++;
    if (rank != 0 || bg != 0 || ba != 0 || row != 900) errors++;

    // Pointer tables: slot 3 of one bank is row 963
    if (rhm_model_ptr_setup(960, 8) != 0) errors++;
    rhm_model_rpt_write(3, 0, 1, 0, 0, 0, 6);
    rhm_model_rpt_write(3, 1, 1, 0, 0, 0, 6);
    rhm_model_fpt_write(0, 0, 0, 6, 0, 1, 3);
    if (rhm_model_translate(0, 0, 0, 6, rank, bg, ba, row) != 1 || row != 963) errors++;
    if (rhm_model_ptr_counter(PTR_CNT_MIGRATIONS) != 64'd1) errors++;
    if (rhm_model_final_check() != 0) errors++;
    rhm_model_free();

    if (errors != 0) $fatal(1, "reference model: %0d errors", errors);
    $display("PASS rhm_model_tb");
    $finish;
  end
endmodule
