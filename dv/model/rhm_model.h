/* Rumba-RHM reference model, C API for the testbench (DPI-C) */
#ifndef RHM_MODEL_H
#define RHM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every address is logical, as on the observed command stream: rank, bank
 * group, bank, row. Physical rows are used only where a function says so.
 * Arguments are plain int so that SystemVerilog can import every function
 * with int, output int and longint arguments.
 */

/* Observed command codes, as cmd_e in rhm_pkg */
#define RHM_MODEL_CMD_ACT 0
#define RHM_MODEL_CMD_PRE 1
#define RHM_MODEL_CMD_PREAB 2
#define RHM_MODEL_CMD_REFAB 3
#define RHM_MODEL_CMD_REFSB 4
#define RHM_MODEL_CMD_RFMAB 5
#define RHM_MODEL_CMD_RFMSB 6
#define RHM_MODEL_CMD_SRE 7
#define RHM_MODEL_CMD_SRX 8
#define RHM_MODEL_CMD_PDE 9
#define RHM_MODEL_CMD_PDX 10

/* Command sources, as src_e in rhm_pkg */
#define RHM_MODEL_SRC_DEMAND 0
#define RHM_MODEL_SRC_META 1
#define RHM_MODEL_SRC_INJECT 2

/* Causes of a fail-safe entry, as loss_e in rhm_pkg */
#define RHM_MODEL_LOSS_GCT 0
#define RHM_MODEL_LOSS_RCC 1
#define RHM_MODEL_LOSS_MITQ 2
#define RHM_MODEL_LOSS_EPOCH 3
#define RHM_MODEL_LOSS_PTR 4

/* Event bits returned by rhm_model_observe */
#define RHM_MODEL_EV_BOUNDARY 0x1
#define RHM_MODEL_EV_DUE 0x2
#define RHM_MODEL_EV_FLIP 0x4
#define RHM_MODEL_EV_VIOLATION 0x8
#define RHM_MODEL_EV_UNDERESTIMATE 0x10
#define RHM_MODEL_EV_FAILSAFE_END 0x20

/* Outcome of rhm_model_mitigated */
#define RHM_MODEL_MIT_MATCHED 0
#define RHM_MODEL_MIT_PROACTIVE 1
#define RHM_MODEL_MIT_UNEXPECTED 2

/* Counter ids for rhm_model_counter */
#define RHM_MODEL_CNT_ACTS 0
#define RHM_MODEL_CNT_REFS 1
#define RHM_MODEL_CNT_EPOCHS 2
#define RHM_MODEL_CNT_DUE 3
#define RHM_MODEL_CNT_OUTSTANDING 4
#define RHM_MODEL_CNT_MATCHED 5
#define RHM_MODEL_CNT_PROACTIVE 6
#define RHM_MODEL_CNT_UNEXPECTED 7
#define RHM_MODEL_CNT_MISSING 8
#define RHM_MODEL_CNT_LATE 9
#define RHM_MODEL_CNT_CANCELLED 10
#define RHM_MODEL_CNT_VIOLATIONS 11
#define RHM_MODEL_CNT_FLIPS 12
#define RHM_MODEL_CNT_UNDERESTIMATES 13
#define RHM_MODEL_CNT_FAILSAFE_ENTRIES 14
#define RHM_MODEL_CNT_MAX_DISTURB 15
#define RHM_MODEL_CNT_REMAP_MISMATCHES 16
#define RHM_MODEL_CNT_ERRORS 17
#define RHM_MODEL_CNT_EXCUSED 18
#define RHM_MODEL_NUM_CNT 19

/* Setup. rhm_model_init returns 0, or -1 with a message for a bad geometry.
 * The swizzle maps physical bit phys_bit from logical bit logical_bit, then
 * XORs the mask, and is the identity until set. */
int rhm_model_init(int ranks, int bank_groups, int banks_per_group, int rows_per_bank,
                   int group_rows, int refs_per_window, int device_radius, int seed);
void rhm_model_free(void);
void rhm_model_set_table(int table_base, int table_rows);
void rhm_model_set_refs_per_epoch(int refs_per_epoch);
void rhm_model_set_swizzle_bit(int rank, int phys_bit, int logical_bit);
void rhm_model_set_swizzle_xor(int rank, int xor_mask);
void rhm_model_set_refresh_offset(int rank, int bg, int ba, int phys_row);
int rhm_model_get_refresh_offset(int rank, int bg, int ba);
void rhm_model_set_device_threshold(int threshold);
void rhm_model_set_verbose(int max_messages);
void rhm_model_set_cycle(long long cycle);
/* The row-count cache's scrub level in the cycle of the next commands. In
 * fail-safe mode the block counts no REF while it is high. */
void rhm_model_set_cache_scrub(int busy);

/* The refresh offset is the physical row that the bank's next REF refreshes
 * first; the getter returns the row that REF 0 of each window starts at. */

/* Thresholds. The reset values apply at once and after every rhm_model_reset,
 * rhm_model_set_thresholds at the next epoch boundary, or at once while the
 * block has not been enabled since its last reset (rhm_model_set_enable).
 * n_pro 0 means T_H/2. */
void rhm_model_set_reset_thresholds(int t_rh, int slack, int t_g, int n_pro, int blast);
void rhm_model_set_thresholds(int t_rh, int slack, int t_g, int n_pro, int blast);

/* Design state changes seen by the testbench. rhm_model_reset(1) when rst_ni
 * falls and (0) when it rises: in between, commands still reach the device
 * oracle but not the tracker, and the release enters fail-safe. Call
 * rhm_model_set_cycle before each observe, so that REFs in the cycle after an
 * epoch's completing REF are dropped as the block drops them, and with the
 * report's cycle before rhm_model_failsafe, ahead of that cycle's commands.
 * A loss that drops the seen state then counts the ACTs of the two cycles
 * before the report as the block does, in the careful case after the drop. */
void rhm_model_reset(int asserted);
/* The slot word of this bank was made bad: the next LOSS_MITQ drops the due
 * rows of this bank alone, less those with a job dispatched. Without it a
 * LOSS_MITQ cancels every due row. */
void rhm_model_slot_fault(int rank, int bg, int ba);
void rhm_model_failsafe(int cause);
void rhm_model_end_failsafe(void);

/* The enable bit of the control register. While it is 0 the tracker ignores
 * ACTs (the oracle still counts them). The model starts enabled, and once this
 * has been called, every rhm_model_reset(0) leaves it disabled as the block is. */
void rhm_model_set_enable(int enabled);
/* A row of a lost RCT line reads T_H - 1. The design keeps a row whose
 * write-back was pending, so a due that follows is not required: if it is
 * never mitigated it counts as excused, not missing, and it is never late. */
void rhm_model_row_lost(int rank, int bg, int ba, int row);

/* A loss whose rows are known: the entry of the row (its group, or the table
 * row itself) takes the careful case at its next ACT, as an unseen entry does
 * in fail-safe mode. A group then becomes hot with every row at T_H - 1, and a
 * table row starts from T_H - 1. careful_for gives the mark an end, after that
 * many epoch boundaries (a lost seen word), and careful's mark lasts until it
 * is used (a lost entry). A fail-safe entry drops every mark, because it makes
 * every entry unseen. careful_pending counts the live marks not yet used. */
void rhm_model_careful(int rank, int bg, int ba, int row);
void rhm_model_careful_for(int rank, int bg, int ba, int row, int boundaries);
int rhm_model_careful_pending(void);

/* For losses whose rows the testbench cannot know: while lenient, a
 * mitigation that is neither due nor proactive is tolerated and counted apart
 * instead of unexpected, and takes off up to the whole estimate. The oracle
 * and the missing and late checks stay as they are. */
void rhm_model_set_lenient(int on);
long long rhm_model_tolerated(void);

/* One observed command; returns RHM_MODEL_EV_* bits */
int rhm_model_observe(int cmd, int src, int rank, int bg, int ba, int row);

/* A job of the row dispatched by the design (hot-row log), whose decrement
 * reaches the tracker at once. A careful ACT of an exact row between this
 * and the job's report makes the row due again. */
void rhm_model_dispatched(int rank, int bg, int ba, int row);

/* A mitigation of the row, taken effect in the design: report it right after
 * observing its last refresh ACT. count is the count the design dispatched
 * (hot-row log), or -1 if unknown, in which case the model takes off its whole
 * estimate and can be late to find the next due. Returns RHM_MODEL_MIT_*. */
int rhm_model_mitigated(int rank, int bg, int ba, int row, int count);

/* Flipped rows, oldest first; returns 1 and the logical address, or 0 */
int rhm_model_pop_flip(int *rank, int *bg, int *ba, int *row);

/* Queries */
long long rhm_model_counter(int id);
int rhm_model_epoch(void);
int rhm_model_failsafe_active(void);
int rhm_model_t_h(void);
/* Count at which the row becomes due: T_H, or lower for a table row */
int rhm_model_due_threshold(int rank, int bg, int ba, int row);
int rhm_model_estimate(int rank, int bg, int ba, int row);
int rhm_model_true_count(int rank, int bg, int ba, int row);
int rhm_model_is_due(int rank, int bg, int ba, int row);
/* Slack given to a due row whose ACTs after becoming due are limited (a row due
 * only because its count was lost is not), else 0 */
int rhm_model_due_slack(int rank, int bg, int ba, int row);
int rhm_model_disturbance(int rank, int bg, int ba, int row);
int rhm_model_phys_row(int rank, int row);
int rhm_model_logical_row(int rank, int phys_row);

/* Remap table: the location that holds a row's data (FPT), and the row that a
 * slot holds (RPT). Moving a row to its own home returns it and clears both.
 * A move into an occupied slot, or into a slot already used in this epoch, is
 * counted as a remap mismatch. rhm_model_translate returns 1 if the row is
 * away, rhm_model_remap_occupant 1 if the location holds a quarantined row. */
void rhm_model_remap_move(int rank, int bg, int ba, int row, int to_rank, int to_bg, int to_ba,
                          int to_row);
int rhm_model_translate(int rank, int bg, int ba, int row, int *to_rank, int *to_bg, int *to_ba,
                        int *to_row);
int rhm_model_remap_occupant(int rank, int bg, int ba, int row, int *home_rank, int *home_bg,
                             int *home_ba, int *home_row);
/* Returns 0 when the design's output matches the table, else 1 (counted) */
int rhm_model_remap_check(int rank, int bg, int ba, int row, int out_rank, int out_bg, int out_ba,
                          int out_row);

/* Pointer tables in DRAM, both copies, from the entry writes that the front
 * end performs. rhm_model_ptr_setup gives the first quarantine row and the
 * number of slots (slot s is in bank s mod banks, row quar_base + s / banks).
 * Between rhm_model_ptr_start and rhm_model_ptr_open (the block's cold or warm
 * start) writes are only recorded. Otherwise an FPT write that names a slot
 * before both RPT copies of that slot name the row, or an RPT change while an
 * FPT copy of the old occupant still names the slot, is a remap mismatch, and
 * every FPT write moves the row's location in the remap table. open checks
 * the tables that the start left and returns the faults found (also counted).
 * rhm_model_ptr_forget empties both tables, for DRAM lost at power-up. */
#define RHM_MODEL_PTR_CNT_FPT_WRITES 0
#define RHM_MODEL_PTR_CNT_RPT_WRITES 1
#define RHM_MODEL_PTR_CNT_MIGRATIONS 2
#define RHM_MODEL_PTR_CNT_ONWARD 3
#define RHM_MODEL_PTR_CNT_RETURNS 4
#define RHM_MODEL_PTR_CNT_ORDER_ERRORS 5
#define RHM_MODEL_PTR_NUM_CNT 6

int rhm_model_ptr_setup(int quar_base, int slots);
/* QUAR_CTRL.ENABLE as programmed for the next start: while 0 (1 after setup),
 * an FPT write that moves a row into a slot is a remap mismatch. Returns stay
 * legal, because rows left in slots by an earlier start are still drained. */
void rhm_model_set_migrations(int allowed);
void rhm_model_ptr_start(int warm);
int rhm_model_ptr_open(void);
void rhm_model_ptr_forget(void);
void rhm_model_fpt_write(int rank, int bg, int ba, int row, int mirror, int valid, int slot);
void rhm_model_rpt_write(int slot, int mirror, int valid, int home_rank, int home_bg, int home_ba,
                         int home_row);
/* 1 if the row has been away from home since the setup */
int rhm_model_ptr_was_away(int rank, int bg, int ba, int row);
long long rhm_model_ptr_counter(int id);

/* End of test: prints the summary and returns the number of errors */
int rhm_model_final_check(void);
void rhm_model_summary(void);

#ifdef __cplusplus
}
#endif

#endif
