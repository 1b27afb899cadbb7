Mitigation queue and victim refresh
===================================

``rhm_mitq`` decides which rows are mitigated and when, and holds demand back
while a mitigation is pending. ``rhm_vref`` carries out a mitigation by
refreshing the aggressor's physical neighbors through the injection port.
Together they provide the tracker's half of the security argument: after the
ACT that brings a row to ``t_h``, the row receives at most ``slack - 1``
further ACTs of any source before its mitigation takes effect.

Queue
-----

Each bank has ``QUEUE_ENTRIES`` (5) queue slots and ``OVERFLOW_ENTRIES`` (36)
overflow slots. The valid, due, table and exact flags of every slot are
flops, and so are the low ``TABLE_IDX_W`` bits of its row, for the due query.
The other fields of a bank's 41 slots are one word of a 1R1W RAM per rank
(``rhm_mitq_slots``). A slot holds a row, its count, the epoch of that
count, the table-row and exact flags, a due flag and an age. A slot is of
one of three classes: a table row (both flags), a table neighbor (exact
only) or an ordinary row. The class decides the lane, the decrement, the
threshold and the due query, as below. A slot is due when its count was at
or above its threshold when it was written, and
a due slot is pinned: it leaves only by dispatch or by a later count of the
same epoch below the threshold. Only due rows live in overflow slots. Every
row appears in at most one slot of its bank.

Count events arrive on ``NUM_CNT_SRC`` valid/ready inputs, which are served
round robin, one event per cycle. An event passes two registers. In the first
it gets its threshold, from the ``t_h`` of its epoch (the active one for the
current epoch, otherwise the one in force before the last boundary). The
threshold is ``t_h`` itself, and for a table row ``t_h - META_EARLY_ACTS``
(8), but at least 1 (see Early grants to a table row). It is then reduced
against the jobs in flight (see below) and enters the second register, the
update stage, which holds one bank. All banks share this one update stage
(``rhm_mitq_update``). The RAM word and the flags of the bank are read in the
cycle before, while the event is in the first register. The flags are read
into a register of their own, together with any write, boundary or loss that
changes them in that cycle, so the update starts from flops rather than from
a select over every bank. The update applies the event and writes the flags
back in the same cycle. The new word goes to a write register and reaches the RAM
in the next cycle. A word still in the write register, or written in the
cycle of the read, is forwarded, so back-to-back events of one bank see each
other. The rules, applied in order, are:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - the row has a slot of the same epoch
     - the slot takes the new count; the slot is freed when the count is 0, or
       when it is no longer due and is an overflow slot or of an earlier epoch
   * - the row has a slot of the current epoch and the event is older
     - ignored
   * - the row has a due slot of an earlier epoch
     - replaced when the event is due, otherwise ignored (the pending
       mitigation stays)
   * - the row has an unpinned slot of an earlier epoch
     - replaced
   * - no slot, count 0, or not due and of an earlier epoch
     - ignored
   * - no slot, due
     - first free queue slot, else the lowest unpinned queue slot, else the
       first free overflow slot
   * - no slot, not due
     - first free queue slot, else the lowest unpinned queue slot when the new
       count is higher, else dropped

A dropped row comes back with its next count event, as in QPRAC (HPCA 2025),
Section 4. Ties for the lowest slot go to the lower slot index. A due event
is never dropped: it is written, or its row has a slot of the current epoch
and the event is older (``due_event_placed``).

A due event for a bank in which every slot is due cannot be placed, even when
it would only update its own slot. This is asserted never to happen
(``overflow_never_full``), and the sizing below shows why. Should it happen,
the event is set aside in a register of its own, the park, with its count
reduced against the removal of that cycle. The update stage goes on applying
removals, so dispatch goes on in every bank and no bank's summary stays
stale, and the intake goes on as well. While the park is taken, an event
leaves the first register for the update stage only when it cannot stall:

* an event that is not due, of any bank except the parked row,
* a due event of another bank that has room (below),
* a due event of the parked bank whose row holds a slot there,
* an acknowledgement alone, which never reaches the update stage.

For the third case the park keeps the rows of its bank's slots as they were
when the event was parked, and the intake compares each event with them.
While the park is taken, the slots of that bank are only freed, never given
to a new row, so an event that matches finds its slot, or a slot freed by a
removal, and it is let past the full bank's stall
(``owned_slot_found``).

A later event of the parked row is merged into the park by the rules of a
slot: of the same epoch it takes over, and the park empties when the row is no
longer due, and of a later epoch it replaces the parked event only when it is
due. A due event of the parked bank for a row without a slot there waits in
the first register, and the intake with it. A dispatch of the parked row reduces the
parked count, as the job table would. The parked event goes back to the update
stage, after any pending removal and ahead of the first register, once its
bank has a slot that is not due. A removal is applied within three cycles of
its dispatch (``removal_applied``), and the park is left within 8 cycles of
the next dispatch from its bank (``park_exits``): three for the removal, two
for the flags and the registered room of the parked bank, and the rest for
removals of other banks, which take the update stage first but come at most
every other cycle.

The intake must not wait for the park, because the dispatch that frees the
slot waits for the bank's job in flight, and that job's next injection may
wait for a credit held by an ACT still in the tracker. The tracker resolves
that ACT only once the queue has taken the count events ahead of it, and
those are behind the parked one. ``mitq_park_credit`` builds this case.

A bank has room while at least ``ROOM_SLOTS`` (``2 * BLAST_MAX + 1``, 5) of
its slots hold no due row. The count is taken from the slot flags in two
registered steps, over parts of 8 slots and then their sum, so it lags the
flags by two cycles. Up to three updates can land between the flags it was
taken from and the update of an event that passes the park, and each makes
at most one slot due, so a bank with room still has a slot that is not due
then. ``rhm_meta`` uses the same room to hold metadata seeds (see Overflow
size).

The banks see an epoch boundary (the cycle in which ``epoch_i.boundary`` is
high) one cycle late, together with the new epoch number. In that cycle every
slot that is not due is freed, because the tracker has reset that count. No
slot or event in the two registers can hold the new epoch by then, and this is
asserted. Due slots of the earlier epoch stay
and are dispatched normally, with their own epoch. Their decrement is then
dropped by the tracker.

Dispatch
--------

Each bank has two registered summaries (``rhm_mitq_summary``), one over its
table-row slots and one over its other slots. The summary of the other slots
names its highest slot by the key (due, count, age), where age is the number
of due arrivals in the bank since the slot became due. So due rows go first,
the highest count first, and among equal counts the oldest. The table summary
uses (due, age, count), so due table rows go oldest first. A table row is due
from ``t_h - META_EARLY_ACTS``, and by count it would wait behind every row
that a fail-safe chain through the table region makes due at ``t_h`` or
above, for the whole chain. A summary holds the due flag, slot, row, count,
epoch and both class flags. Only the bank that the update
stage has just written is recomputed, from the write register: the best slot
of each part of 4 is registered, and the best part is written to the summary.
Within a part we compare every pair of entries at once and take the entry
that beats all the others, which leaves one compare and one select in front
of each register. From the update stage until the cycle after its summary is
written a bank is stale, and it is not eligible. Both summaries of a bank are recomputed from the same write. At a boundary
every summary, and every slot in the write register and the part register,
that is not due is dropped. In a fail-safe chain this serves the inner victims first, because
``rhm_vref`` refreshes them first and their count events arrive first.

Jobs of table rows run on a lane of their own. A bank is eligible on the
table lane when its table summary is due and not stale and the bank has no
table job in flight (``TABLE_JOBS_PER_BANK`` = 1). A bank is eligible for due
dispatch on the other lane when its other summary is due and not stale and
the bank has fewer than ``JOBS_PER_BANK`` (1) other jobs in flight. The two
counts are kept apart, so a table row never waits for the bank's other job,
whose refreshes may wait on the row-count cache. A REF seen on
``obs_i`` (REFab for every
bank of its rank, REFsb for bank ``ba`` of every bank group of its rank) sets
a proactive request for each bank it covers. A bank with a proactive request
and no due summary is eligible for proactive dispatch when its top slot's
count is at least ``max(n_pro, slack)``. The lower limit ``slack`` keeps the reduction
rule below exact. This limit is registered, so no proactive dispatch is made
in the cycle after a boundary, in which it may still be the old one. The request is cleared by the next dispatch from the bank, or
when the bank is free and its summary, which reflects the state after the REF,
is not eligible.

The choice is a registered tree. The first level picks one eligible bank in
each group of 8 banks, table lane before other due rows before proactive,
round robin from the bank after the group's last dispatch, and registers it
with its lane. The second level first checks
every group's candidate against its bank, which must still be free and not
stale. Because a summary counts as stale in the cycle after it is written, a
candidate that passes still matches its bank's summary, and the check selects
single bits only. It then picks among the
candidates that pass, table lane first, then any due candidate before any
proactive one, round robin from the group after the last dispatch. The pick
is dispatched when a job id of its lane is free (the lowest free one of
``0 .. JOB_SLOTS - 1``, or of the ``TABLE_JOB_SLOTS`` (4) ids above them for
the table lane), the job register of its lane is free, the decrement register
of its class is empty and no removal is pending. The table lane takes part in
both levels only while one of its ids and its job register were free in the
previous cycle (``table_lane_yields``). Without that rule a table pick waiting
for an id would hold the tree. A fail-safe chain through the table region
keeps all four table ids busy for as long as the chain runs, so every due row
of the other lane, the table's neighbors among them, would wait for the whole
chain. The decrement's ready is not passed through, because the tracker forms
it late in its cycle. This costs nothing while the tracker takes a decrement at once,
because the pending removal already keeps the next dispatch two cycles away.

A dispatch, in one clock edge:

* loads the job (``MIT_VREF``, ``proactive`` set for a proactive dispatch, the
  summary's row, count and epoch) into the job register of its lane
  (``table_job_o`` for a table row),
* loads a decrement of ``amount = count`` with the same epoch into the
  ``dec_gct`` register for an exact row (a table row or a neighbor), else
  into ``dec_rcc``,
* records the job in the job table under its id, and counts it against its
  bank from the next cycle, through a register decoded by bank,
* loads the removal of the slot, which is applied (only if the slot still
  holds the same row) by the first update of that bank: the event in the
  update stage in the next cycle if it is of that bank, otherwise a removal
  that takes the update stage in the cycle after, while the first register
  waits,
* pulses ``log_valid_o`` in the next cycle (``LOG_MIT_QUAR`` for a due job
  that the quarantine takes, else ``LOG_MIT_PRO`` or ``LOG_MIT_VREF``) and
  ``STAT_MIT_QUAR``, ``STAT_MIT_PRO`` or ``STAT_MIT_VREF`` to match.

A job is retired in the cycle after ``vref_done_valid_i`` names its id,
because retirements are registered on arrival. The bank counts as busy for
that cycle too. The id stays taken after that until the tracker has
acknowledged the job's decrement (see below), or until the job's epoch is no
longer the current one. The quarantine hook gets a due job of the other lane, instead
of ``rhm_vref``, only when ``quar_job_ready_i`` and ``quar_job_take_i`` are
both 1, the row is not a table row and fail-safe is off. The quarantine
retires such a job through ``rhm_vref`` with the victim refresh of its move.
Proactive dispatch uses the other lane only, so a table row is mitigated when
it is due.

Reduction against jobs in flight
--------------------------------

The tracker subtracts the dispatched count when the decrement arrives, so a
count event that the tracker produced before that, but that reaches the queue
after the dispatch, is stale: it would bring the row back as due and a second
decrement would then remove real ACTs. We therefore reduce every event by the
count of a job of the same bank, row and epoch that is in flight or whose
decrement the tracker has not acknowledged yet: an event count ``c >= j``
becomes ``c - j``, which is what the tracker holds once it has applied the
decrement, and an event ``c < j`` is dropped. The comparison is made against
the job table when the event leaves the first register, and the update stage
repeats it against the pending removal, which covers an event that left the
first register in the cycle of the dispatch.

The tracker acknowledges each decrement in its count stream, by job id
(``cnt_i.ack``, one bit per id), in the event that first reports a count with
the decrement applied. That is the decrement's own event, or the event of the
merged fill when the decrement waited in a miss entry of the cache. The
exact counters also acknowledge a decrement that changes nothing, with an
event that carries only the acknowledgement (``ack_only``), which the queue
takes without passing it to the update stage. Events of one row come from
one source in the order the tracker made them, so every event ahead of the
acknowledgement is stale and every event behind it is not. The
acknowledgement takes effect in the first cycle of its event in the first
register, and that event is not reduced by the job it acknowledges once the
job has retired. An event held there longer keeps no acknowledgement, so it
cannot reach a later job that takes the same id.

A decrement of an earlier epoch is dropped by the tracker and is not always
acknowledged, so a retired job of an earlier epoch leaves the table at once,
as its decrement has nothing left to remove. Its acknowledgement may still
arrive after the id is taken again, and because it names its epoch it then
matches only a job of that earlier epoch, which has already stopped
reducing.

For example, row X is dispatched at count 40 while the cache waits for a
metadata response that X's decrement is queued behind, and the job retires.
Two more ACTs of X hit in the cache meanwhile and report 41 and 42. Both are
reduced to 1 and 2, because the decrement is not acknowledged, and the event
that acknowledges it reports 2 again. Without the acknowledgement 42 would be
due again, and the second decrement would take 42 off a count that holds 2.

The rule is exact if no event produced after the decrement reaches ``j`` while
the job is in flight. For a due job that needs as many further ACTs of the
row as its threshold, which the throttle forbids while the threshold is above
the row's slack bound, and for a proactive job it needs
``j >= slack`` further ACTs, hence the lower limit on proactive dispatch. At
most one job of a row and epoch reduces an event (``reduce_one_job``).

Throttle
--------

``act_allow_o[b]`` is registered and is low during reset. For each bank we keep:

* ``since``: while the bank has a due slot, a due event arriving or a job in
  flight, the ACTs of any source seen on ``obs_i`` for the bank, starting from
  ``count - threshold + 1`` of each due event that reaches the bank (the
  largest one wins), and from 1 for a dispatch; 0 when nothing is
  pending. A dispatch reaches the bank one cycle late, through a register
  decoded by bank, so the start value then is 1 plus an ACT of the bank seen
  in the dispatch cycle, and that value (``start``) also enters the decision
  of that cycle. The start value is taken before the event is reduced, and a due
  slot keeps the bank pending until the cycle after it leaves, so ``since``
  can only be higher than the exact count,
* ``floor``: the same start value for due events of the bank still in the two
  event registers or the park,
* ``U``: ``unres_gct_i[b] + unres_rcc_i[b]`` of the previous cycle, which is
  registered, plus 1 when an ACT of the bank was seen in the previous cycle.
  The tracker's count only rises by the ACTs seen, so this is at least the
  current sum, and the late input stays off the decision path,
* ``seeds``: ACTs of any source other than ``SRC_INJECT`` seen for the bank
  that can still start a chain. Each such ACT adds one. In a cycle in which
  the bank is quiet (not pending, and no due event of the bank in the two
  registers) the count is first cut to ``min(seeds, U)``, because with no due
  row, job or due event left, a seed can only start a chain while one of the
  bank's ACTs is unresolved, and each unresolved ACT makes at most one row
  due. The decision uses the count after the cut.

act_allow falls in the next cycle when any of these holds:

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - ``max(since, floor, start) + U >= slack + 1 - 3 - 2 * blast - migration - short``
     - the slack bound (below); ``blast`` is 2 or 1, ``migration`` is
       ``MIGRATION_ACTS`` (2 with the quarantine and PRAC, 1 with the
       quarantine alone, 0 without it), ``short`` is
       ``META_EARLY_ACTS + 1 - t_h`` when ``t_h <= META_EARLY_ACTS`` and 0
       otherwise (see Early grants to a table row)
   * - ``seeds >= 2``
     - the overflow bound (below)
   * - ``fifo_hold_i`` of the bank's rank, or ``prac_hold_i[b]``
     - tracker FIFO reserve, PRAC back-off
   * - the cycle after a boundary
     - the banks compare with a registered limit, which follows a new slack
       or blast radius one cycle late
   * - ``epoch_i.failsafe`` and the bank is not idle
     - in fail-safe mode every ACT can make a row due, so demand waits while
       the bank has anything in flight

While ``cfg.enable`` is 0, ``rhm_top`` forces act_allow low. act_allow gates
demand ACTs only. Metadata and injected ACTs keep coming and are counted like
any other.

Minimum slack
~~~~~~~~~~~~~

Let row X reach its threshold with ACT ``a0``. We count X's ACTs after
``a0``. For a row other than a table row the threshold is ``t_h``, and table
rows are treated in Early grants to a table row, below.

1. Until X's due event is taken by the queue, all of X's later ACTs are
   unresolved too, because the tracker resolves the ACTs of one row in order,
   and ``a0`` itself is in ``U``. From then on the event's excess
   ``count - t_h`` and every later ACT are in ``since`` (which starts one
   higher) or in ``U``. The event registers are covered by ``floor``, and the
   tracker reports an ACT in ``unres`` from the cycle after it is seen, the
   same cycle in which ``since`` counts it. ``U`` as registered is never
   below the tracker's count of the cycle. A proactive dispatch counts from
   the cycle after it, through ``start``, which holds the value ``since``
   will take. So at any decision, X's ACTs after ``a0`` seen before that
   cycle number at most ``max(since, floor, start) + U - 1``.
2. A decision that keeps act_allow high therefore leaves at most
   ``L - 2`` ACTs of X behind it, where ``L`` is the right-hand side of the
   first condition.
3. If the decision in cycle t holds demand, act_allow is low from t+1, the
   scheduler may still issue demand ACTs up to t+3 (``L_ALLOW`` = 2), and the
   observed-stream register in ``rhm_top`` shows them up to t+4. With the
   decision of t-1 covering ACTs seen up to t-2, ACTs seen in cycles t-1 to
   t+4 are not covered: six cycles, so at most 3 ACTs to one rank
   (``WINDOW_ACTS``, see Latency budgets).
4. ACTs that act_allow never stops: one refresh from the job of each
   neighbor within the blast radius (``2 * blast``; each neighbor is mitigated
   once while X waits, because it would need its threshold in more ACTs to
   become due again), and the metadata ACTs of X that the due query does
   not hold (``migration``, below, and for a table row the early ACTs of
   Early grants to a table row).

The metadata ACTs of item 4 come from row bursts. A new burst to a due table
row is held through the due query, but a burst that is already open is not.
With the quarantine built, the migration read of X is one row burst that
opens X with one metadata ACT. With PRAC built too, the front end may
suspend an open burst when ``act_stop_o`` rises, precharging the row and
activating it again with a second metadata ACT once the stop falls, so the
migration read of X costs 2 ACTs. A table row or a quarantine slot row whose
burst is open when it becomes due costs one ACT in the same way, the resumed
one, and such a row is never migrated, so the migration read is the worst
case. The quarantine is the only client that opens row bursts, so
``migration`` is 0 in both builds without it. We assume one suspension per burst. A row burst lasts a few
hundred cycles, and a second stop within it needs a second alert or a
second ``RAAMMT`` crossing of the bank after the RFM's credit of ``RAAIMT``.

.. list-table::
   :header-rows: 1

   * - Build
     - ``migration`` (``MIGRATION_ACTS``)
   * - quarantine and PRAC (``rtl/rhm.f``)
     - 2
   * - quarantine without PRAC (``rtl/rhm_noprac.f``)
     - 1
   * - PRAC without quarantine, and neither (``rtl/rhm_noquar.f``,
       ``rtl/rhm_base.f``)
     - 0

Item 4 also assumes that X does not wait long for its dispatch. A neighbor
that is a table row takes metadata ACTs all the time, and in fail-safe mode a drop
of the seen state puts it back at ``t_h - 1``, so during a long wait it can be
mitigated again and refresh X a second time. A row of the other lane
therefore does not wait behind table jobs that wait for an id (see Dispatch).

The total is ``L - 2 + 3 + 2 * blast + migration``, which equals
``slack - 1`` while ``t_h`` is above ``META_EARLY_ACTS``, so ``short`` is 0.
``L`` must be at least 1, or demand is held all the time, and
with ``L = 1`` a bank is held whenever one of its ACTs is unresolved. Hence:

.. list-table::
   :header-rows: 1

   * - Build
     - Minimum slack (``L = 1``)
     - Slack for ``L = 2``
   * - blast radius 2, quarantine and PRAC
     - 9
     - 10
   * - blast radius 2, quarantine without PRAC
     - 8
     - 9
   * - blast radius 2, no quarantine
     - 7
     - 8
   * - blast radius 1, quarantine and PRAC
     - 7
     - 8
   * - blast radius 1, quarantine without PRAC
     - 6
     - 7

The register rejects a slack below ``rhm_cfg_pkg::SLACK_MIN``, which must be
at least the minimum of the build at blast radius 2: it is 9 in the build
with the quarantine and PRAC and 8 in the others. The default slack (10)
gives ``L = 2`` in the full build and ``L = 3`` with the quarantine alone, so
an unresolved ACT does not hold its bank at once. A slack below the minimum is
still safe, because ``L <= 0`` holds demand on the bank at all times.

Note that ``a0`` is the ACT that brings the row's count, less the counts of
its jobs already dispatched, to ``t_h``. The tracker applies a decrement some
time after the dispatch, so its own count can pass ``t_h`` while the job is in
flight, as in this case at slack 8: row X is dispatched proactively at count
``t_h - 1``, one more ACT of X is seen before the dispatch but resolved only
after a long miss, and the job's refresh ACTs follow that ACT. The tracker
then counts ``t_h`` for an ACT that the job has already covered, and the
queue reduces the event to 1. That ACT is not ``a0``, and the ACTs after it
count toward the next time X becomes due.

Early grants to a table row
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metadata port holds a new row-opening request to table row X once the
due query answers 1 for X, and the queue answers 1 from the cycle in which
X's due event enters the first register, call it c, until X's job retires.
A request granted before that still opens X afterwards, with a metadata ACT
that act_allow does not stop. We call these the early ACTs of X. They come
from two kinds of request:

* Requests granted before c. At c each of them either has had no response
  yet, so it holds a metadata credit of its rank, or its ACT has been seen
  after ``a0``. Such an ACT is still unresolved at c, because the table
  queue keeps X's events in order and the event of ``a0`` has just been
  taken, so it is counted in ``fifo_meta``. The front end reports an ACT at
  least 4 cycles before its response, and the credit is returned one cycle
  after the response, so every such request is in one of the two counts,
  and the credit rule keeps their sum within ``META_CREDITS``.
* Requests granted in or after c on an answer from before c. The port
  keeps an answer with its head until the head's next query. A grant takes
  the head, and the client's next head waits for an answer of its own, so
  each client makes at most one such grant.

X therefore takes at most ``META_EARLY_ACTS = META_CREDITS +
NUM_META_CLIENTS = 8`` early ACTs. We keep them out of the slack: a table row
is due at ``t_x = t_h - META_EARLY_ACTS``, so ``a0`` brings X to ``t_x``. The
sum above plus the early ACTs is at most ``slack - 1 + META_EARLY_ACTS`` ACTs
after ``a0``, and at most ``slack - 1`` of them come after X reaches
``t_h``. ``SLACK_MIN`` does not change, and a table row is mitigated 8 ACTs
sooner than other rows (at 232 instead of 240 at T_RH 500 and slack 10).

The rest of the argument holds for ``t_x`` as it does for ``t_h``. The event,
``since`` and the due query all use the event's own threshold. A table row
in the careful case starts at ``t_h - 1`` and its ACT brings it to ``t_h``,
which is due. No table row is dispatched proactively, and the decrement of a
table row's job takes its count, as for any row. The tracker sends every
ACT of a table row as an event of its own, so the first event at or above
``t_x`` makes it due.

A threshold cannot go below 1, so when ``t_h`` is at most
``META_EARLY_ACTS``, ``t_x`` is 1 and the row's own room of ``t_h - 1`` ACTs
falls short by ``short = META_EARLY_ACTS + 1 - t_h``. The throttle limit
then takes the rest, for every row, and the sum after ``a0`` is
``slack - 1 - short + META_EARLY_ACTS``, of which ``t_h - 1`` come before X
reaches ``t_h``, which leaves ``slack - 1``. Such a ``t_h`` needs a slack of
at least 56, so ``L`` stays above 40. For example, at T_RH 128 and slack 60,
``t_h`` is 4, a table row is due at its first ACT, ``short`` is 5 and ``L``
is 61 - 3 - 4 - 2 - 5 = 47. Like the slack, ``short`` follows a new ``t_h``
one cycle after a boundary.

The reference model makes a table row due at ``t_x`` and gives it a slack of
``slack + t_h - t_x``. The assertion ``table_due_early`` in ``rhm_mitq``
checks that every table-row event of the current epoch at or above
``t_h - META_EARLY_ACTS``, and not 0, is taken as due.

Overflow size
~~~~~~~~~~~~~

A row becomes due either by an ACT that is not a refresh injection (a seed) or
by a refresh ACT of a job in its bank, which extends that job's chain. With
one job of each lane in flight per bank at most two chains grow at a time. In fail-safe mode
every unseen row is at ``t_h - 1``, so each refresh makes its victim due, and a
mitigated row counts exactly from then on, so it is never due again in the
chain: each row is mitigated at most once per seen-state drop and a chain
ends. Because victims are refreshed inner first and the queue serves equal
counts oldest first, each dispatch in a chain, on either lane, adds at most
one new due row on its outer side, and a chain holds at most
``2 * blast + 1`` due rows with its job in flight.

The seed condition bounds the demand seeds that can still start a chain:
while act_allow is high, ``seeds <= 1``, and at most 3 more ACTs (step 3
above) can follow, so a bank never has more than 4 live chains of demand
seeds. Metadata ACTs are not gated by act_allow. After a reset, or any loss,
each first metadata ACT to a row of a group not seen since is a seed too, for
example the copy writes of the rows that the quarantine's drain returns home
one after another. We keep room for ``META_SEEDS`` (``META_CREDITS``, 4)
live chains of metadata seeds per bank, as many as the metadata credits let
into the tracker at once, and ``rhm_meta`` holds the seeds that would go past
it (see Room for metadata seeds). A chain is live while it
has a due row, a job, a due event in the registers, or an unresolved ACT, and
the cut at quiet cycles only drops seeds that have no unresolved ACT left,
which have either ended their chain or never started one. The capacity is therefore

``CAPACITY = (4 + META_SEEDS) * (2 * BLAST_MAX + 1) + JOBS_PER_BANK = 41``,
and ``OVERFLOW_ENTRIES = CAPACITY - QUEUE_ENTRIES = 36``.

Example: blast radius 2, fail-safe, four demand ACTs to distant rows arrive
before act_allow takes effect, so four rows are due (metadata seeds add
chains in the same way). The first job makes its
four victims due (7 due rows), and so do the second, third and fourth (16).
Each later dispatch removes one due row and adds at most one, so the bank
holds at most 16 due rows plus the one being refreshed. The ``mitq_chain_r2``
test runs exactly this case with 81 rows at ``t_h - 1`` around each seed. It
sees 324 mitigations, one per row, and at most 17 due rows at once.

The argument needs the seen state to stay put while a chain runs. A drop in
the middle of a chain puts the rows it has mitigated back at ``t_h - 1``, and
every due row and job in flight then starts a chain of its own. The tracker
therefore drops its seen state when fail-safe mode is entered, and a later
loss only extends the mode (see the tracker specification, Fail-safe state).
Repeated losses, for example a late tracker scrub at every boundary of a
short epoch, thus add no chain. A late cache scrub would need a drop of its
own, because cached counts of any row may then alias the new epoch. So in
fail-safe mode the tracker counts no REF while the cache scrubs for the last
boundary, and no boundary in the mode overruns the cache's scrub, however
short the epochs are programmed (tracker specification, Hold for the
cache's scrub).

One case still drops the seen state twice. A loss in the very cycle in which
the completing REF of a boundary is counted, out of fail-safe mode, enters
the mode one cycle before that boundary, and if the boundary overruns the
cache's scrub, the cache's loss report drops the state again three cycles
after the entry. Only rows mitigated in those three cycles can be due once
more after it, at most one per lane and bank, whose job retired there. The
sizing does not count them (see Limitations).

Dispatch never waits for room in the queue, so the chain always drains: every
job retires once its refresh ACTs are seen, and injections run on their own
credits, which the tracker frees as the queue takes its count events. The
park lets those events pass a full bank (see Queue), except in the case
under Limitations.

Room for metadata seeds
~~~~~~~~~~~~~~~~~~~~~~~

``rhm_meta`` grants a row-opening request of the pointer walk, the copy
engine or the table initializer only while the bank of its row has room,
which ``room_o`` exports per bank from a register. A bank has room while
``ROOM_SLOTS`` (5) of its slots hold no due row, that is, while it could still
take one more chain. So a metadata seed of these clients never enters a bank
that could not hold its chain, and the seeds of a bank that lacks room wait
until its dispatches have freed slots. ``room_o`` is also high for a bank
whose job of the other lane is the quarantine's, because that job retires
only after its move, and the move's reads and writes go to the bank.

The hold must not stop the dispatch that frees the room. A bank's due rows
are dispatched when the job of their lane has retired and an id is free:

* A table job retires on table credits, which only ACTs in the table queue
  hold, and its decrement goes to the exact counters (see Bound on a due
  table row). Neither waits for a metadata request.
* A job of the other lane retires on injection credits, which the tracker
  frees as the row-count cache takes its operations, and its id is freed by
  the acknowledgement of its decrement, which also comes through the cache.
  The cache's requests are therefore never held for room. The walk, the copy
  engine and the table initializer are not on this path, except for the
  quarantine's own job, whose bank counts as having room.

The cache opens only RCT rows, and the counts of a bank's rows lie in that
bank's own ``RCT_DRAM_ROWS`` rows from ``table_base + RCT_ROW_OFFSET`` (the
row-count cache specification, RCT address): 1 row in the reduced size and
16 at full size. They are table rows, each with its exact counter and seen
bit. The cache's requests to a due RCT row wait for the row's job through
the due query, and after that job the row is seen until the seen state is
dropped again. So each RCT row is a seed of the cache at most once per drop,
and the cache starts at most ``RCT_DRAM_ROWS`` chains in a bank per drop.

The overflow size does not count these chains. In the reduced size they
are one per bank and drop. At full size the swizzle may spread the 16 RCT
rows of a bank over the table's physical block (only the block is fixed, not
the order of the rows in it), for example 16 rows apart. Their chains then
do not meet, and 16 cache seeds in one fail-safe period can keep about
16 x 2 x ``BLAST_MAX`` = 64 rows of the bank due, more than its 41 slots.
Counting them would make ``CAPACITY`` = (``SEED_MAX`` + ``META_SEEDS`` +
``RCT_DRAM_ROWS``) x ``CHAIN_ROWS`` + ``JOBS_PER_BANK``, 121 at full size and
46 in the reduced size. A full-size synthesis with that size (``make
synth``) gave 225,582 um2 and 899,662 cells, against 154,680 um2 and 499,060
cells with 41 slots, and ``rhm_mitq`` alone grew from 42,056 to 113,146 um2.
The size is therefore left at 41 (see Limitations).
``top_meta_seed_room`` opens the one RCT row of a bank in fail-safe mode
while the bank chains, and checks that the model never has more rows of the
bank due than it has slots.

For example, after a loss the copy engine returns quarantined rows home while
bank 3 runs a fail-safe chain with 37 due rows. The next copy write to a home
row of bank 3 waits, and the chain's dispatches go on. Once a dispatch has
left 5 slots without a due row, the write is granted. ``meta_room`` checks
the hold at the unit, and the assertion ``OpenOnlyWithRoom`` in ``rhm_meta``
checks every grant.

Latency budgets
---------------

Several constants depend on how many cycles the pipelines around the
queue take, and ``rhm_cfg_pkg`` derives each of them from named stage counts,
so that a stage added to one of those paths changes the constant with it.

.. list-table::
   :header-rows: 1

   * - Constant
     - Derivation
     - Value
   * - ``WINDOW_CYCLES``
     - ``UNRES_STAGES + ALLOW_STAGES + L_ALLOW + OBS_STAGES``: U registered
       with the ACT of its cycle (2), act_allow registered (1), the
       scheduler's reaction (2) and the observed-stream register of
       ``rhm_top`` (1), item 3 of the minimum slack
     - 6
   * - ``WINDOW_ACTS``
     - ACTs of one rank in ``WINDOW_CYCLES``, at one every ``ACT_SPACING``
       (2) cycles, rounded up
     - 3
   * - ``SLACK_MIN``
     - ``WINDOW_ACTS + 2 * BLAST_MAX + MIGRATION_ACTS``, and never below 8
     - 9 with the quarantine and PRAC, 8 otherwise
   * - ``GCT_EPOCH_DELAY``
     - ``GCT_COUNT_LATENCY - EPOCH_LATENCY``: cycles from an ACT seen to its
       counting cycle, less those from a REF seen to its boundary
     - 0

The throttle limit and the queue's capacity follow ``WINDOW_ACTS``. A stage on
the path from the observed stream to act_allow, or a slower scheduler, widens
the window. At 7 or 8 cycles ``WINDOW_ACTS`` becomes 4 and ``SLACK_MIN`` 10 in
the full build. The default slack still meets it, but with ``L = 1``, which
holds a bank whenever one of its ACTs is unresolved. The assertions
``obs_stages`` in ``rhm_top``, ``throttle_follows_bound`` in the throttle and
``CountLatency`` in the tracker fail when a pipeline and its constant
disagree.

Stages inside the tracker or the row-count cache do not enter the slack
bound. An ACT is in ``unres_o`` of the tracker from the cycle after it is seen
until the cache or the table FIFO takes it, then in ``unres_o`` of the cache
until two cycles after the queue takes its event, and in ``floor`` while the
event is in the queue's registers. These counts follow the ACT, not a number
of cycles, so a deeper pipeline keeps the ACT in U longer and never leaves it
uncounted. With the tracker's check stage put back, an ACT seen in cycle
315,069 of ``top_many_sided`` was in the tracker's count from 315,070 to
315,074 and in the cache's from 315,075 to 315,078, and its event was taken
in 315,077. The tracker FIFO reserve (``LATENCY_RESERVE``) does not depend on
the tracker's depth either, because ``held`` counts every operation in the
pipeline.

The epoch of an ACT is the other budget. By the specification an ACT seen
before the REF that completes an epoch belongs to that epoch. The tracker
counts it with the epoch of the cycle ``EPOCH_LATENCY`` after it is seen,
where a boundary raised by a REF of the same cycle would begin, and delays the
epoch to its counting cycle when that lies later (see the tracker
specification).

Three changes that each added one cycle once made passing tests fail, and
none of them was short of slack:

* A check stage in the tracker took the epoch of cycle t+3. The ACT seen
  right before the completing REF then counted as the first of the new epoch.
  In ``top_many_sided`` the row's count in the new epoch was one above the
  reference model's, so its proactive dispatch carried 215 against the
  model's 214. The model takes a count above its estimate for one of an
  earlier epoch and subtracts nothing, so it found the row due 26 ACTs later,
  while the block had subtracted 215. act_allow was right for the block's
  count throughout. ``top_epoch_edge_act`` reaches the same edge directly, and
  with the check stage the row due in the old epoch is never mitigated and
  ``DueActsWithinSlack`` fails on its tenth ACT. With the epoch delayed as
  above, the stage passes both tests.
* A read stage in the row-count cache, and once the quarantine's copy
  overlap, made ``top_q_reset_warm`` fail through the testbench. It released
  the reference model after programming the block, about 100 cycles after
  the reset, while ``rhm_epoch`` counts REFs from the release. A REF in
  between left every later model boundary one REF late, so the model was
  still in fail-safe mode when the block was not and made a row due that the
  block counted cold. The testbench now releases the model with the reset.
  With that, the read stage passes ``top_q_reset_warm``.

Slot parity
-----------

The slot RAM stores a parity bit with each word. The update stage checks it
when the word came from the RAM rather than from the forwarding registers
and the bank has at least one valid slot. The second condition is needed
because the RAM is not reset, so a word that was never written can read back
with bad parity, and it is enough because a bank gets a valid slot only by a
write of its whole word.

A bad word cannot be trusted for any slot, so we drop the whole bank. The
update of the bad word goes ahead and writes its result, and in the next
cycle the bank's valid flags are cleared and the summary recomputed from that
write sees no valid slot. An update of the same bank in that cycle is held
for one cycle, so that it reads the cleared flags, because its own flags were
read in the cycle before they were cleared. ``ERR_MITQ_PARITY`` and ``LOSS_MITQ``
pulse one cycle after the flags are cleared. The due rows of the bank are lost with it, and the loss puts the
tracker in fail-safe mode, in which the next ACT of such a row makes it due
again (see the tracker specification, fail-safe mode and the seen state). A summary of the bank
that was registered before the error still holds correct fields, so a
dispatch from it in the cycle of the error is a real row. Its removal finds
no slot and is dropped.

No register bit injects an error into this RAM. The ``mitq_parity`` test
forces the RAM's read error in the update cycle of a bank that holds due
rows, and checks the two pulses, that none of the dropped rows is dispatched
and that the queue takes and dispatches new rows afterwards.

Due query
---------

``due_hit_o`` answers ``due_query_i`` of the previous cycle (it is 0 when
``due_query_valid_i`` was 0). It is 1 when the queried bank has a due
table-row slot whose stored row bits equal the low ``TABLE_IDX_W`` bits of the
queried row, when the row has a job of either lane in the job table, or when
the row has a due event in one of the two event registers or the park. The
metadata port asks only about table rows, and ``table_base`` is aligned to
``TABLE_ROWS``, so the low bits name the table row. A neighbor's slot never answers. A due
table row therefore holds the metadata requests to itself until its job
retires, and no others.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port of ``rhm_mitq``
     - Meaning
   * - ``cnt_valid_i``, ``cnt_ready_o``, ``cnt_i``
     - count events, one per cycle taken, round robin; no ready in reset or in
       the first cycle after it
   * - ``dec_rcc_*``, ``dec_gct_*``
     - decrements with the job's id, one per dispatch, in dispatch order per
       channel
   * - ``cnt_i.ack``, ``cnt_i.ack_only``
     - acknowledgements of decrements by job id, in the count stream
   * - ``vref_job_*``, ``table_job_*``, ``quar_job_*``
     - jobs of the other lane, of the table lane and of the quarantine hook;
       a job may leave before or after its decrement
   * - ``vref_done_*``
     - retirement by id, of any lane; the id must be in flight
   * - ``unres_gct_i``, ``unres_rcc_i``
     - unresolved ACTs per bank, counted from the cycle after the ACT is seen
   * - ``fifo_hold_i``, ``prac_hold_i``
     - hold demand on a rank or a bank
   * - ``act_allow_o``
     - registered, one bit per bank
   * - ``room_o``
     - registered, one bit per bank: at least ``ROOM_SLOTS`` slots hold no
       due row, or the bank's job of the other lane is the quarantine's
   * - ``due_query_*``, ``due_hit_o``
     - due query, answered in the next cycle
   * - ``log_*``, ``stat_o``
     - one pulse per dispatch; ``STAT_THROTTLE`` in each cycle after one with
       any act_allow low
   * - ``err_o``, ``loss_o``
     - ``ERR_MITQ_PARITY`` and ``LOSS_MITQ`` pulse together for a slot word
       read with bad parity (see Slot parity)

Victim refresh
--------------

``rhm_vref`` takes one job per cycle into a four-stage pipeline and a table of
``JOB_SLOTS + TABLE_JOB_SLOTS`` entries indexed by job id. Jobs of table rows
come on their own port (``table_job_*``), straight from ``rhm_mitq`` and past
the quarantine, and take the intake first. The first stage registers the job.
The second maps the aggressor to physical space with the rank's swizzle,
``physical = permute(logical) ^ xor_mask`` where physical bit i is logical bit
``perm[i]``. The third forms the candidates ``p - 1``, ``p + 1``, ``p - 2``,
``p + 2`` in this order (the last two only when ``thr_i.blast2``). A candidate
below 0 or above ``ROWS_PER_BANK - 1`` is skipped. The fourth maps each victim
back through the inverse (logical bit ``perm[i]`` is bit i of
``victim ^ xor_mask``) and writes the table. The inverse permutation is
rebuilt from ``cfg_i`` every cycle, which is enough because the swizzle
changes only while the block is disabled.

Each cycle, one job is chosen among those with a victim not yet issued, table
jobs first and round robin within each lane, and its first such victim is
loaded into the injection register as ``INJ_REF_ROW`` with the logical row.
Each lane has its own credits per rank. A job of rank r on the other lane is
chosen only while

``(its lane's injections of rank r loaded and not yet seen) + fifo_inj_i[r] < INJ_CREDITS``,

and a table job only while

``(its lane's injections of rank r loaded and not yet seen) + fifo_inj_exact_i[r] < TABLE_INJ_CREDITS``.

The victims of a table row are exact rows (see the tracker document, "Exact
rows"), so a table job's credits are held only by ACTs in the table queue,
which never waits on the row-count cache. The other lane counts every
injected ACT that the tracker holds, table jobs' included, which only makes
it more cautious.

The check is registered. It is formed one cycle ahead from our next count and
the tracker's count of this cycle, for both outcomes of this cycle's issue.
An injection is counted from the cycle it is loaded, which is no later than
its acceptance, and leaves its lane's count three cycles after an ACT is seen
that marks one of that lane's victims. The
tracker counts the ACT from the cycle it is seen, so an ACT is counted twice
for a few cycles rather than not at all.

Every ACT of source ``SRC_INJECT`` on ``obs_i`` is matched, one cycle later,
against the victims that are issued and not yet seen, with the same rank, bank
group, bank and row. It marks exactly one of them as seen (the lowest table
position). When two jobs refresh the same victim, each ACT is thus counted for
one job, and either job may be credited first, which is correct because the
ACT follows both dispatches. A job retires when every victim it has is seen,
with one pulse of ``done_valid_o`` per cycle, lowest id first; a job without
victims retires two cycles after it is written. ``stat_o`` is always 0.

Bound on a due table row
------------------------

A due table row never waits on the row-count cache or on a job of the other
lane: its count event comes through the table queue, it is dispatched on its
own lane with its own job ids, its job issues on its own credits, which only
ACTs to exact rows hold, and its decrement goes to the tracker's exact
counters, which refuse it only on the table queue's own level. The bound
below rests on the scheduler's obligation in the interface specification
(Injection port): the ACT of every injection on ``obs_i`` within
``SCHED_INJ_CYCLES`` (2,189) cycles of its valid, outside self-refresh and
power-down of its rank, a burst of postponed REFs and ``act_stop_o``
included.

Let row X become due with an ACT seen in cycle t. Its count event is queued in
t+3 and leaves the table queue within ``TABLE_DRAIN_CYCLES`` (2 x
``NUM_CNT_SRC`` x ``EVT_FIFO_DEPTH`` = 256) cycles, because the queue holds
at most 32 events and the intake takes one of them at least every
2 x ``NUM_CNT_SRC`` cycles. The update and the table summary follow within
a few cycles. From then on the bank has a due table row, and

* a table credit is free again within ``TABLE_VICTIM_CYCLES`` = 4 x 2,190 +
  2,189 + 256 + 8 = 11,213 cycles of its last release: the injections ahead
  of its next victim (below), the scheduler, the drain of the table queue and
  the pipelines,
* a rank has at most ``TABLE_JOB_SLOTS`` x 2 x ``BLAST_MAX`` = 16 table
  victims to issue and ``TABLE_INJ_CREDITS`` = 2 credits, so a table job
  retires within ``TABLE_JOB_CYCLES`` = 16 + 8 x 11,213 = 89,720 cycles of
  its dispatch,
* a bank whose table summary is due waits for a table id behind at most
  every other bank once, ``TABLE_JOB_SLOTS`` at a time, so a bank with a due
  table row or a table job retires a table job within
  ``TABLE_PROGRESS_CYCLES`` = (``NUM_BANKS`` / ``TABLE_JOB_SLOTS`` + 1) x
  89,720 cycles: 1,525,240 cycles (2.5 ms at 600 MHz) at full size and
  269,160 in the reduced size.

The injections ahead of a victim are the ones whose time in the port
register comes between the release of a credit and the valid of the next
victim on the port. The scheduler takes an injection at the latest when it
shows its ACT or RFM, so each of them holds the register for at most
``PORT_HOLD_CYCLES`` = ``SCHED_INJ_CYCLES`` + 1 = 2,190 cycles, the extra
cycle being the load. ``rhm_vref`` takes the credit when it loads the victim
into its own register. Without PRAC that register drives the port, and the
victim waits only for the injection that holds it (``TABLE_AHEAD_INJ`` = 1).
With PRAC the output register of ``rhm_prac`` drives the port. An injection
in the register of ``rhm_vref`` waits there for the one in ``rhm_prac`` and
for at most one RFM, because ``rhm_prac`` loads a waiting refresh-row
injection next after every RFM (``PRAC_AHEAD_INJ`` = 2, a wait of 4,380
cycles). The victim thus waits for the injection in the register of ``rhm_vref``, the
one in ``rhm_prac`` and an RFM behind each (``TABLE_AHEAD_INJ`` = 4). For
example, with both registers full when a credit is freed, the order can be:
the injection in ``rhm_prac``, an RFM, the injection of ``rhm_vref``, a
second RFM, and then the victim. Without PRAC the figures are 4,643, 37,160,
631,720 and 111,480 cycles. The assertion ``OneRfmAhead`` in ``rhm_prac``
checks that no second RFM is loaded while a refresh-row injection waits.

If k due table rows of the bank are served before X (older, or as old and
of a higher count), X's job retires within
``t + 3 + 256 + 8 + (k + 1) x TABLE_PROGRESS_CYCLES`` cycles, and the metadata
requests to X wait no longer. k is at most the due table rows of the bank
when X becomes due, which the overflow bound above limits, and in one
fail-safe chain through the
table region it is at most 2 x ``BLAST_MAX``, because the chain serves inner
victims first.

These figures are times, and the slack does not depend on them. The minimum
slack counts the ACTs of X after ``a0``, and none of its terms grows with
the wait. Demand to the bank is held by act_allow as soon as the bank has
the due row, new metadata requests to X are held by the due query, and the
early ACTs are counted apart. A refresh ACT of X comes from the job of a
neighbor, which is mitigated at most once while X is due: its neighbors
among the table rows are served oldest first on the same lane, so a
neighbor that becomes due after X goes after X. A neighbor outside the
table region takes no demand ACT while the bank is held, so it cannot gather
a second threshold either (a drop of the seen state aside, see Overflow
size). A slower scheduler therefore makes X wait longer, but leaves
``slack``, ``L`` and ``SLACK_MIN`` as they are. Only the assertion below and
the drain bound of the repeated-loss tests use the figures.

The assertion ``table_lane_progress`` in ``rhm_mitq`` checks the per-bank
step of this bound in every simulation: a counter per bank runs while the
bank has a due table summary or a table job in flight, outside self-refresh
and power-down of its rank, restarts at every retirement of a table job of
the bank, and must stay within ``TABLE_PROGRESS_CYCLES``. In
``top_sched_late`` (``make test``) the scheduler shows every injection close
to its obligation and works off postponed REFs back to back while table-row
chains run in every bank, and the longest count of a bank was 30,725 cycles
(reduced size). ``top_sched_rfm`` (``make test``) runs the same chains with
fixed-interval RFMs every 1,000 cycles, each taken 800 cycles after its
valid, so an RFM waits on every load of the port. The longest wait of a
refresh-row injection at ``rhm_prac`` was 803 cycles and the longest count
of a bank 40,149 cycles, against 269,160. In ``top_dr08_rcc`` (``make
test``) the longest wait of a tracker operation at the cache, which includes
the hold of the cache's requests to a due RCT row after each of four block
resets, was 482 cycles, against the test's limit of 4,000.

Wait on the other lane
~~~~~~~~~~~~~~~~~~~~~~

The other lane has no time bound. A due row X of that lane waits for its
bank's job of the lane, whose refreshes take injection credits that the
tracker frees only as the row-count cache takes its operations. A miss in
the cache waits for the front end, up to the metadata time-out, and a miss
to a line of a due RCT row also waits for that row's table job, which can
take ``TABLE_PROGRESS_CYCLES``.

For most rows the slack needs no time bound. While X is due, act_allow holds
demand to its bank beyond the throttle limit, so a neighbor of X that is an
ordinary row takes only refresh and copy ACTs and cannot gather its
threshold again (a drop of the seen state aside), and X takes at most one
refresh from each neighbor (item 4 of Minimum slack), however long it waits.

A row within ``BLAST_MAX`` of the table region (a table neighbor, exact, on
this lane) is different. Its neighbors there are table rows, which take
metadata ACTs that act_allow does not hold, and such a row T is due again
after ``t_x`` more of them. T is served on the table lane whatever X waits
for, and each further mitigation of T refreshes X once more, an ACT that
item 4 does not count. So this is not only an extra refresh: X can take more
than ``slack - 1`` ACTs after ``a0``, one for each further mitigation of T.
With demand to X's bank held, the metadata ACTs to T come from the cache's
reads and write-backs for the bank's refresh ACTs and for its ACTs that were
unresolved when the hold began, and, with the quarantine, from the table
walks of requests to the bank and from the steps of moves. The first are a
few per job. The walks are bounded only by the requests to the bank that the
front end and the scheduler hold while its demand waits, and no rule of the
interface bounds those. New requests to T wait while T is due, so each
further mitigation of T needs ``t_x`` metadata ACTs after its last job. When ``t_h`` is at most
``META_EARLY_ACTS + 1``, ``t_x`` is 1, and each metadata ACT to T while X
waits can cost X one ACT. For example, at T_RH 200 and slack 10 a table row is
due again 82 metadata ACTs after its job, while up to ``JOB_SLOTS`` (8)
jobs of the other lane in one rank share its four credits, so with the
scheduler at its 2,189 cycles per refresh the job that X waits for can take
eight rounds, about 17,500 cycles. ``top_lane_wait`` builds this case (see
Limitations).

Limitations
-----------

* The row-count cache's metadata requests are exempt from the room rule,
  because every injection credit waits on the cache. It starts at most
  ``RCT_DRAM_ROWS`` chains in a bank per drop of the seen state (Room for
  metadata seeds), and the overflow size does not count them. That is one
  chain in the reduced size, and the sizing has no proof that it fits.
  At full size up to 16 chains can run at once in one bank when the swizzle
  spreads its RCT rows, which can need more slots than the bank has. A full
  bank then behaves as in the case below. Sizing for these chains would cost
  about 46% more area at full size.
* The seen state is dropped a second time for one entry to fail-safe mode
  when the entry comes from a loss in the cycle that counts the completing
  REF of a boundary which overruns the cache's scrub (Overflow size). The
  rows whose jobs retired in the three cycles between the drops, at most one
  per lane and bank, can be mitigated once more, and the capacity does not
  count them. A bank that fills anyway stops the intake: the first due
  event that finds it full waits in the park, and every event that needs no
  new slot in that bank goes on, but a due event of a row without a slot
  there (a chain's outer victim) waits in the first register, and the
  intake with it. If the bank's job in flight then needs a credit held by
  an ACT whose event is behind that event, the bank stays full. No test
  builds the case.
* The bound on a due table row takes every injection ahead of a table
  victim to leave the port register within ``SCHED_INJ_CYCLES``. An
  injection of the other rank can stay there while that rank is in
  self-refresh or power-down, because the interface does not count those
  cycles, and ``table_lane_progress``, which pauses only for the victim's
  own rank, would then count the wait.
* A table neighbor of the other lane can take one refresh ACT past the
  slack for each further mitigation of a table row beside it while it waits
  (Wait on the other lane). Nothing bounds the metadata ACTs that the table
  row takes in that time. ``top_lane_wait`` builds the case and fails.
* A dispatch waits while the removal of the previous one is pending, so at
  most one dispatch is made every two cycles.
* The overflow size assumes that the refreshes of a chain, at most
  ``2 * BLAST_MAX`` per row, do not make a row it has mitigated due again.
  That needs a threshold above ``2 * BLAST_MAX``, so ``t_h`` above 4, and
  above 12 for a table row, whose threshold is 8 lower.
* Ages saturate at 255 due arrivals, after which rows of equal count and age
  go in slot order, and table rows of equal age by count.
* The throttle is conservative: ``since`` restarts only when the bank has
  nothing pending, and while a bank has a due row or a job in flight every
  seed counts until the bank is quiet again.

Verification
------------

The testbenches (``dv/unit/mitq`` and ``dv/unit/vref``) run in the reduced
configuration from random initial state, with assertions on. ``tb_rhm_mitq``
plays the tracker (exact counts per row and epoch, in-order resolution with
random latency and long misses, decrements applied later and acknowledged
in the count stream), the victim
refresh engine (identity adjacency) and a scheduler that issues demand ACTs
on the act_allow value of three cycles earlier, the latest that ``L_ALLOW``
allows, at two cycles between ACTs of a rank. Its oracle counts, for every
row, the ACTs after ``a0`` (as defined above, with a job counted from the
cycle it appears at the job port) until a job of that row retires that was
accepted no earlier than ``a0`` was seen, and fails above ``slack - 1``. In
the ``mitq_bound``, ``mitq_bound_slow`` and ``mitq_dec_late`` runs it also
fails when the jobs of a row in an epoch take more than the ACTs counted for
the row in that epoch, from its starting count, which is the underestimate a
stale event would cause. ``tb_rhm_vref`` checks every
injection against the next victim expected for its job, the credit rule each
cycle, and that each retirement is covered by seen refresh ACTs.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``mitq_queue``
     - replacement of the lowest entry, dropped lower rows, own-entry update,
       proactive order at REF, nothing below ``n_pro``, due order by count
       and age, due row replacing an unpinned entry
   * - ``mitq_round_robin``
     - one round over all banks before any bank's second job
   * - ``mitq_epoch``
     - pending mitigation across a boundary with its epoch, non-due entry of
       the earlier epoch dropped, late events of the earlier epoch
   * - ``mitq_chain_r1``, ``mitq_chain_r2``
     - the fail-safe chain above: one mitigation per row, capacity never
       exceeded
   * - ``mitq_bound*``
     - the slack bound per row under hammering, holds, boundaries, slow jobs,
       slack 8 and blast radius 1; due-query answers
   * - ``mitq_bound_edge``
     - one row hammered at the full rate at slack 8 while its four neighbors,
       due ahead of it, each refresh it once; the row must see at least
       ``2 * blast + 1`` ACTs after ``t_h`` and never more than ``slack - 1``
   * - ``mitq_reset``
     - reset in mid-traffic, a due event offered as reset ends
   * - ``mitq_park``
     - more due rows in one bank than it has slots while its job is held: the
       event that finds the bank full waits in the park (with
       ``overflow_never_full`` switched off), a row of the other rank follows,
       and everything drains with one dispatch per row
   * - ``mitq_park_credit``
     - bank 0 full with its job in flight, whose injections wait for a credit
       that the ACT of a bank 1 event holds, queued behind the parked event,
       a later count of a row with a slot in bank 0 and one of the parked
       row: the queue takes those events, the job retires, and every row of
       bank 0 is dispatched once, with its last count
   * - ``mitq_table_hold``
     - every table id held by a job in flight while more banks have due table
       rows; a due row of the other lane is still dispatched within 100
       cycles, and each table row once after the jobs retire
   * - ``mitq_dec_late``
     - every decrement reaches the tracker 1,500 cycles after its handshake,
       long after its job retires, and later ACTs of the row are counted
       first; the jobs of a row in an epoch never take more than the ACTs
       the tracker counted for it
   * - ``vref_*``
     - random permutations and identity, both blast radii, bank edges, eight
       jobs sharing victims, exhausted credits, reset in mid-traffic
