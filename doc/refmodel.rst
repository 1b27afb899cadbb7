Reference model
===============

The reference model is a C99 library (``dv/model/rhm_model.c``) that the
top-level testbench calls over DPI-C, in Verilator and in the second
simulator. It is written from the specification alone. It sees the same
observed command stream as the block and holds four things: the tracker as
the specification defines it, the rows that the tracker makes due, the remap
table, and an exact per-row disturbance oracle that also plays the device's
part in refresh and bit flips. The SystemVerilog imports are in the package
``rhm_model_dpi`` (``dv/top/rhm_model_dpi.sv``), and the C declarations in
``dv/model/rhm_model.h``.

Every geometry is set at run time by ``rhm_model_init``, so one build serves
the full, reduced and formal configurations. Rows per bank and rows per group
must be powers of two. The full size (8,388,608 rows, blast radius 2) takes
about 150 MB, and a full-size run of random ACTs costs about 1 us per ACT,
mostly cache misses.

Tracker
-------

The model counts every ACT of every source, as Hydra (ISCA 2022) does, with
the thresholds in force in the current epoch:

* T_H = T_RH/2 - slack, and the effective group threshold is
  min(T_G, T_H - 1).
* A cold group counts every ACT to its rows, and its count is the estimate of
  each of them. The ACT that brings the group to T_G makes it hot and sets
  each of its rows to T_G, so that ACT is counted once.
* A row of a hot group counts its own ACTs.
* Table rows (``rhm_model_set_table``) count exactly and never join a group.
* An epoch ends when every bank has received REFs_per_epoch REFs since the
  last boundary. A REFab counts for every bank of its rank, and a REFsb for
  bank ``ba`` in every bank group. A bank at its target stops counting, and
  REFs in the cycle after the completing REF are lost, as in the block. REFs
  of a rank in self-refresh, and REFs while the block is in reset, are not
  counted. In fail-safe mode a REF is not counted either while the cache
  scrubs for the last boundary (tracker specification, Hold for the cache's
  scrub): the testbench gives the model the cache's scrub level of each
  cycle with ``rhm_model_set_cache_scrub`` before its commands, and the
  model holds a REF shown in cycle c when the block's level is high in
  cycle c+1 and either that scrub level is high or a completing REF was
  shown in cycles c-4 to c-2. At the boundary every count restarts from zero, and thresholds
  written with ``rhm_model_set_thresholds`` take effect. From a reset until
  the first enable after it (``rhm_model_set_enable``) they take effect at
  once, because the block's active thresholds follow its shadow registers
  until then.
* While the block is disabled, the tracker ignores ACTs.

A row is due when its estimate reaches T_H. It stays due, across epoch
boundaries, until the testbench reports its mitigation. For example, with
T_RH 500, slack 8 and T_G 200, T_H is 242: rows 9 and 11 hammered in turn make
group 0 hot after 100 ACTs each, both rows read 200, and row 9 is due on its
142nd ACT.

Comparison with the design
--------------------------

The testbench reports each mitigation of the design with
``rhm_model_mitigated``, right after it has observed the mitigation's last
refresh ACT. The model classifies the report:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
   * - Matched
     - The row is due in the model
   * - Proactive
     - Not due, but its estimate reached N_PRO in this epoch or the previous
       one, or it is the first such report after an ACT counted in a hot
       group in an earlier epoch (the row-count cache reports such an ACT
       that reaches it after the boundary due in its epoch when it no longer
       holds the row's count, an over-estimate, see ``doc/rcc.rst``, and the
       queue may hold that due row across any number of boundaries), or it
       follows an aliased ACT or a dropped slot (see below)
   * - Unexpected
     - Neither (an error)

The model then mirrors the design's decrement. With the count that the design
dispatched (from the hot-row log), it subtracts that count when the row was
due in the current epoch, or when it was not due and the count is not above
the estimate. A row is due in the current epoch when it became due there, or
when it was due from an earlier epoch and an ACT of this epoch left it at or
above T_H. That ACT's due event replaces the row's slot in the design with a
count of this epoch (mitigation specification, "Queue"), and the tracker
applies the decrement of a job at that count. A row due only in an earlier
epoch gets no decrement, because the design drops a decrement from an earlier
epoch.

The design can dispatch the old slot before the due event of the new epoch
reaches its queue. The tracker then drops the job's decrement, and the row is
dispatched again in the same epoch at a count above the model's estimate. A
report of a row that is not due, in the epoch of the row's last report and
with a count above the estimate, therefore first gives back the decrement
taken at that report. For example, with T_H 242, a table row due in one
epoch and not yet mitigated reads 243 after the careful ACT of a loss in the
next epoch and one more ACT. A job reported at 243 leaves 0. A job reported
at 242, a count of the old epoch, leaves 1, and the row's next job, at 243,
gives the 242 back and leaves 0. With an unknown count (-1),
the model subtracts its whole estimate. This never produces a false missing
or late report, but it lets the model find the row's next due a few ACTs
after the design does.

The design sends the decrement when it dispatches the job, and the model
subtracts it only at the report, which is the same as long as the ACTs in
between only add to the count. A careful ACT of an exact row in between
writes the count anew (see the tracker specification, "Fail-safe mode and
the seen state"), and the design's decrement has then gone to the old
count. The testbench therefore also reports each dispatch with
``rhm_model_dispatched``. When a careful ACT comes between a row's dispatch
and its report, the report subtracts nothing and the row stays due, with
its slack counted from that ACT. No due event is returned for that ACT, so
the testbench's own count of the ACTs after the first due runs on to the
report. For example, with T_H 240, a table row
dispatched at 241 that takes its first ACT after a second loss reads 240 and
is due again when its job is reported.

Two rules are checked against every due row. A row must receive at most
slack - 1 further ACTs, of any source, between becoming due and the report
(otherwise it is late). A row still due at ``rhm_model_final_check`` is
missing. The testbench should let every mitigation in flight finish before
the final check.

The model also keeps each row's true count since its last reported
mitigation or the start of the epoch, and reports an underestimate if the
estimate is ever below it.

Pointer tables
--------------

In builds with the quarantine the model keeps both copies of both pointer
tables, FPT (one entry per row) and RPT (one per slot), as the front end
performs their writes. The testbench decodes every entry that a write lands on,
through the table layout of the quarantine specification, and reports it
with ``rhm_model_fpt_write`` or ``rhm_model_rpt_write``. Slot s lies in bank
s mod the number of banks, at row quar_base + s / banks.

An FPT write is what moves a row. FPT[X] written with slot S puts X at S's
location, and FPT[X] cleared puts it home. The block holds X's requests from
before the first FPT write until the release, so no request of X can leave
between the write and the release, and every request that leaves is checked
exactly against the row's location at that time. A move is a migration when
the row was home and an onward move when it was in a slot. The model also
checks the order of the writes:

* FPT[X] may name S only after both copies of RPT[S] name X;
* RPT[S] may change only after neither FPT copy of its old row names S;
* a move may not go into a slot that holds another row, or into a slot used
  earlier in the epoch (as for ``rhm_model_remap_move``);
* no row may move into a slot while migrations are off
  (``rhm_model_set_migrations``). Returns stay legal, because a warm start
  can leave rows in a half that is then drained.

Between ``rhm_model_ptr_start`` and ``rhm_model_ptr_open``, which bracket the
block's cold or warm start, writes are only recorded. When the start ends, a
cold start must have left every entry of both copies empty, and every row is
then at home. A warm start must have left the two copies of every entry
equal, and FPT[X] = S exactly when RPT[S] = X. Each row is then where its
primary FPT entry says. Every failed check counts as a remap mismatch. For
example, with two banks and slots from row 960, slot 3 is row 961 of bank 1:
RPT[3] := row 5 in both copies and then FPT[5] := 3 moves row 5 there, while
FPT[5] := 4 with only one copy of RPT[4] written is a mismatch.

Device oracle
-------------

The oracle works on physical rows. The swizzle of each rank maps a logical row
to a physical row as ``physical = permute(logical) ^ xor_mask``, where
physical bit ``i`` is taken from logical bit ``perm[i]``. For every row and
every neighbor within the device's blast radius, it counts the neighbor's
ACTs since the row was last restored. A row is restored by its own ACT (a
refresh injection included) and by the device's rolling refresh. Each REF
refreshes the next rows_per_bank / refs_per_window rows of each bank it
covers, in physical order, from a random per-bank offset. The testbench can
name the physical row that a bank's next REF starts at. The rolling refresh is not aligned to the epoch. ACTs and REFs
observed while the block is in reset still reach the oracle.

A violation is a pair count that reaches the limit (T_RH_prev + T_RH)/2,
where the two values are the T_RH of the previous and the current epoch. It is
T_RH while the threshold is unchanged. This is the bound that the tracker
guarantees across a threshold change. A flip is a pair count that reaches the
device threshold (the reset T_RH unless set). ``rhm_model_pop_flip`` returns
the logical address of each flipped row, so that the testbench can poison
its data. Each restoration interval reports a pair at most once.

Reset and fail-safe
-------------------

``rhm_model_reset(1)`` is called when ``rst_ni`` falls. The design loses every
pending mitigation, so the model cancels its due rows (counted as cancelled,
not missing). ``rhm_model_reset(0)`` starts a new epoch, returns the
thresholds to their reset values, leaves the block disabled (once the
testbench reports the enable bit with ``rhm_model_set_enable``) and enters
fail-safe mode. In fail-safe mode
the first ACT to a group, or to a table row, not seen since the loss makes
every row of it read T_H - 1, so that ACT makes its row due. A mitigated row
then counts exactly. The mode ends at the second epoch boundary, or with
``rhm_model_end_failsafe`` for the cold-boot register. ``rhm_model_failsafe``
enters the mode for a loss without a reset. Every loss restarts the count of
two boundaries. A loss clears the seen state when it starts the mode, and a
cache loss clears it again while the mode is on only when no loss cleared
it in the report's cycle or the two before, as the tracker specification
says (Fail-safe state). A loss of the mitigation queue also cancels due
rows, those of one bank (below).

The block drops the seen state in the cycle after the loss report, and it
counts an ACT three cycles after the observed stream shows it: one in the
stream's input register (interface specification, Observed command stream)
and two in the tracker (tracker specification, Pipeline and timing). For a
report in cycle l, an ACT shown in cycle l - 2 or l - 1 is therefore counted
after the drop, unseen and in fail-safe mode. It takes the careful case and
its entry stays seen. An ACT shown in cycle l - 3 or earlier is counted
before the drop, and its entry is unseen afterwards. The testbench tells the
model of the report in cycle l, after the ACTs of the two cycles before, so
the model keeps its last few ACTs with their cycles (``rhm_model_set_cycle``
is called with the report's cycle first). At a drop it gives each ACT of
cycles l - 2 and l - 1 the careful result: a table row or neighbour reads
T_H, and a group turns hot with every row at T_H - 1 or above and the ACT's
row at T_H or above. For example, with T_H 242 and a cache loss reported in
cycle 105, a table row shown in cycle 103 reads 242 and is due, and its job
later brings it to 0. Had it been shown in cycle 102, it would read its old
count until its next ACT, which would take the careful case.

This rule follows the block in both directions, so an ACT is never put after
the drop where the block counts it before. An epoch boundary can fall between
the ACT and the report when the completing REF is shown in cycle l - 1 and
the ACT in cycle l - 2. The block then counts the ACT careful in the old
epoch, so the model marks its entry seen and its row due at T_H of that
epoch, with no count left in the new one.

The end of the mode is ordered the same way. The block lowers the level in
the cycle after the second boundary, three cycles after the completing REF
is shown, and it counts an ACT in the mode when the level is high in the
cycle the tracker sees the ACT or two cycles later (tracker specification,
Pipeline and timing). The ACTs shown in the two cycles after that REF are
therefore still counted in the mode, in the new epoch, and the model counts
them so.

The two boundaries that end the mode are counted from the report. A
boundary comes three cycles after its completing REF is shown, and a
boundary in the cycle of the report does not count (tracker specification,
Fail-safe state). So for a report in cycle l, a completing REF shown in
cycle l - 2 or l - 1, which the model has already taken, gives the first
boundary after the loss, and one shown in cycle l - 3 or earlier does not.
The level falls in the cycle after the second boundary, so when the model
ended the mode at a REF shown in cycle l - 3 or later, the mode is still on
in the block in cycle l. The loss then only extends it, and only a cache
loss drops the seen state. For example, with the mode ending at a REF
shown in cycle 1,199, a tracker loss reported in cycle 1,200 keeps every
entry seen and leaves one boundary to go, while one reported in cycle
1,203 starts the mode anew.

A slot word with bad parity drops the due rows of its bank alone
(mitigation specification, Slot parity). The testbench names that bank
with ``rhm_model_slot_fault`` when it flips the word, and at the
``LOSS_MITQ`` report the model cancels the due rows of the bank that have
no job dispatched. Their counts stay in the tracker, so the next ACT of
such a row makes it due again. A due event can still reach the queue after
the bank is cleared, so the next report of a dropped row is accepted as
proactive. Without a named bank the model cancels every due row.

A tracker scrub pass that the next boundary cuts short in fail-safe mode
leaves the seen state (tracker specification, Epoch bit and scrub), so an
entry that no pass reached since its last ACT, two or more epochs back in
an epoch of the same parity, reads its old count and hot flag. That only
raises the block's estimate, so the model owes nothing for it. When an ACT
meets a seen entry whose last ACT was an even number of epochs back, the
model marks the row, and the row's next report that is neither due nor
proactive is accepted if a ``LOSS_GCT`` was reported for every pass in
between. If the row was already due at that ACT, its old slot can be
dispatched before the ACT's due event reaches the queue, which then takes a
new slot, so the report of the old slot leaves the mark for the next one. The model cannot tell which entries a pass reached, or which
rank's pass was late. For example, a table row due at 91 in epoch 58,
whose job was dispatched in epoch 66 with that count and so without a
decrement, with passes 59 to 65 late, reads 92 in the block after its
first ACT of epoch 66, and its job dispatched at 94 two ACTs later is
accepted.

``rhm_model_row_lost`` raises a row of a hot group to T_H - 1, as for an
RCT line that came back uncorrectable. The row cache keeps the count of a row whose write-back to that line was pending, which the
testbench cannot see, so a due that follows a lost count is not owed. If it
is never mitigated it is counted as excused, not missing, and it is never
late. The row is exact again after its next reported mitigation.

Note that the fail-safe chain covers whole banks. Each victim refresh
activates rows at T_H - 1, which become due in turn, so a single ACT after the
loss leads to one mitigation of every row of its bank.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``rhm_model_init``, ``rhm_model_free``
     - Geometry, refs per window, device blast radius, seed
   * - ``rhm_model_set_table``, ``rhm_model_set_refs_per_epoch``
     - Static registers
   * - ``rhm_model_set_swizzle_bit``, ``rhm_model_set_swizzle_xor``
     - Swizzle of a rank
   * - ``rhm_model_set_refresh_offset``, ``rhm_model_get_refresh_offset``
     - First physical row of a bank's rolling refresh
   * - ``rhm_model_set_device_threshold``
     - Pair count at which the device flips
   * - ``rhm_model_set_reset_thresholds``, ``rhm_model_set_thresholds``
     - T_RH, slack, T_G, N_PRO (0 for T_H/2), blast radius: at once and after
       reset, or at the next boundary
   * - ``rhm_model_reset``, ``rhm_model_set_enable``, ``rhm_model_failsafe``,
       ``rhm_model_end_failsafe``, ``rhm_model_row_lost``,
       ``rhm_model_slot_fault``
     - Design state changes, and the bank of a slot word made bad
   * - ``rhm_model_observe``
     - One observed command (``cmd_e`` and ``src_e`` codes), returns event
       bits (boundary, due, flip, violation, underestimate, fail-safe end)
   * - ``rhm_model_dispatched``
     - A job that the design dispatched, from the hot-row log
   * - ``rhm_model_mitigated``
     - A mitigation that took effect, with the dispatched count or -1
   * - ``rhm_model_pop_flip``
     - Next flipped row
   * - ``rhm_model_counter``
     - Counters below
   * - ``rhm_model_estimate``, ``rhm_model_true_count``, ``rhm_model_is_due``,
       ``rhm_model_due_slack``, ``rhm_model_disturbance``, ``rhm_model_t_h``,
       ``rhm_model_epoch``, ``rhm_model_failsafe_active``
     - State of one row, or of the model
   * - ``rhm_model_phys_row``, ``rhm_model_logical_row``
     - Swizzle and its inverse
   * - ``rhm_model_remap_move``, ``rhm_model_translate``,
       ``rhm_model_remap_occupant``, ``rhm_model_remap_check``
     - Remap table: moves, where a row's data is, what a slot holds, and a
       check of a translation
   * - ``rhm_model_ptr_setup``, ``rhm_model_ptr_start``, ``rhm_model_ptr_open``,
       ``rhm_model_ptr_forget``
     - Pointer tables: geometry, a start and its end, DRAM lost
   * - ``rhm_model_set_migrations``
     - ``QUAR_CTRL.ENABLE``: while 0, a move into a slot is a remap mismatch
   * - ``rhm_model_fpt_write``, ``rhm_model_rpt_write``
     - One pointer entry that the front end has written
   * - ``rhm_model_ptr_was_away``, ``rhm_model_ptr_counter``
     - Whether a row has ever left home, and the counts of entry writes,
       migrations, onward moves, returns and order faults
   * - ``rhm_model_final_check``, ``rhm_model_summary``
     - Summary, and the number of errors

.. list-table:: Counters that are errors
   :header-rows: 1

   * - Counter
     - Meaning
   * - violations
     - Pair counts that reached the limit
   * - flips
     - Pair counts that reached the device threshold
   * - underestimates
     - Estimate below the true count
   * - unexpected
     - Mitigations of rows neither due nor proactive
   * - missing
     - Rows still due at the final check
   * - late
     - Due rows that took slack or more ACTs before their report
   * - remap mismatches
     - Translations that differ from the table, moves into a slot that is
       occupied or was used earlier in the epoch, pointer writes out of order,
       and tables that a start left wrong

Not modeled
-----------

* The warm start's decisions, the Bloom filters and the pointer cache are
  not modeled. The model checks the tables that a start leaves, not the
  steps it takes.
* RFM is ignored. An in-DRAM RFM restores victims in a real device, so the
  oracle is conservative there.
* The device does not refresh in self-refresh, because no REF is reported
  there. No ACT happens in self-refresh, so no count grows.
* PRAC counters, act_allow and the timing of mitigations are the
  testbench's concern.

Tests
-----

``make -f dv/model/model.mk model-test`` builds and runs the unit test alone.
The test list entry ``model_unit`` runs the same cases through DPI-C in both
simulators. The cases are computed by hand from the specification: the Hydra
estimate at T_G and with T_G above T_H - 1, double-sided hammering to due
with the slack check, T_H - 1 ACTs on each side of an epoch boundary under a
threshold change, REFsb and self-refresh counting, the rolling refresh,
Half-Double at blast radius 2 through a swizzle, the exact rows (table rows
and their neighbours under three swizzles at blast radii 1 and 2, and rows
just outside that count in their group), a fail-safe chain over a whole bank
with table rows, a table row dispatched before a second loss and again after
it, a due table row made due again by a loss in the next epoch, ACTs shown
one, two and three cycles before a loss report and one with a boundary
between, ACTs just after the fail-safe end, losses reported one to four
cycles after a completing REF, a slot-parity loss of one bank, the pointer tables (write order, onward move,
return, cold and warm start), and the full geometry. ``model-dpi-check``
compiles the simulator's DPI prototypes against ``rhm_model.h``.

The entry ``model_exact_careful`` runs, with ``+review``, a case that once
showed the model and the specification apart. A table row hammered to 244 in
one epoch (due at 242 and not yet mitigated) takes one more ACT after a loss.
The tracker specification writes near_due + 1 = 242 for that careful ACT,
whatever the row held before, so the decrement of the dispatched 242 leaves 0.
The model now does the same.
