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

Each bank has ``QUEUE_ENTRIES`` (5) queue slots and ``OVERFLOW_ENTRIES`` (16)
overflow slots, all in flops. A slot holds a row, its count, the epoch of that
count, the table-row flag, a due flag and an age. A slot is due when
its count was at or above the threshold of its epoch when it was written, and
a due slot is pinned: it leaves only by dispatch or by a later count of the
same epoch below the threshold. Only due rows live in overflow slots. Every
row appears in at most one slot of its bank.

Count events arrive on ``NUM_CNT_SRC`` valid/ready inputs, which are served
round robin, one event per cycle. An event passes two registers. In the first
it gets the ``t_h`` of its epoch (the active one for the current epoch,
otherwise the one in force before the last boundary). In the second it is reduced against the jobs
in flight (see below), and then it updates its bank in the same cycle. The
rules, applied in order, are:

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
for a bank in which every slot is due stalls the event input, even when it
would only update its own slot. This is asserted never to happen
(``overflow_never_full``), and the sizing below shows why.

The banks see an epoch boundary (the cycle in which ``epoch_i.boundary`` is
high) one cycle late, together with the new epoch number. In that cycle every
slot that is not due is freed, because the tracker has reset that count. No
slot or event in the two registers can hold the new epoch by then, and this is
asserted. Due slots of the earlier epoch stay
and are dispatched normally, with their own epoch. Their decrement is then
dropped by the tracker.

Dispatch
--------

Every cycle each bank registers an offer: its highest slot by the key (due,
count, age), where age is the number of due arrivals in the bank since the
slot became due. So due rows go first, the highest count first, and among
equal counts the oldest. The choice takes three registers. Each part of 4
slots registers its best slot and key, each group of 4 parts registers the
best of those, and the best group then selects the offer, whose fields are
read from the slot in that cycle. Within a part or a group we compare every
pair of entries at once and take the entry that beats all the others, which
leaves one compare and one select in front of each register. The offer
therefore shows the order of three cycles earlier and the contents of one
cycle earlier, and a slot freed in between leaves the bank without an offer for
a cycle. In a fail-safe chain this serves the inner victims
first, because ``rhm_vref`` refreshes them first and their count events arrive
first.

A bank is eligible for due dispatch when its offer is due and it has fewer than
``JOBS_PER_BANK`` (1) jobs in flight. A REF seen on ``obs_i`` (REFab for every
bank of its rank, REFsb for bank ``ba`` of every bank group of its rank) sets
a proactive request for each bank it covers. A bank with a proactive request
and no due offer is eligible for proactive dispatch when its top slot's count
is at least ``max(n_pro, slack)``. The lower limit ``slack`` keeps the reduction
rule below exact. This limit is registered, so no proactive dispatch is made
in the cycle after a boundary, in which it may still be the old one. The request is cleared by the next dispatch from the bank, or
when the bank is free and its offer, which reflects the state after the REF, is
not eligible.

The choice is a registered tree. The first level picks one eligible bank in
each group of 8 banks, due before proactive, round robin from the bank after
the group's last dispatch, and registers it. The second level first checks
every group's candidate against its bank, which must still be free and whose
current offer must still name the same slot and row. It then picks among the
candidates that pass, any due candidate before any proactive one, round robin
from the group after the last dispatch. The pick is dispatched when a job id
is free (``JOB_SLOTS``, lowest free id), the job register is free and the
decrement register of its class is free.

A dispatch, in one clock edge:

* loads the job (``MIT_VREF``, ``proactive`` set for a proactive dispatch, the
  offer's row, count and epoch) into the job register,
* loads a decrement of ``amount = count`` with the same epoch into the
  ``dec_gct`` register for a table row, else into ``dec_rcc``,
* records the job in the job table under its id and counts it against its bank,
* frees the slot in the next cycle (only if it still holds the same row),
* pulses ``log_valid_o`` in the next cycle (``LOG_MIT_PRO`` or
  ``LOG_MIT_VREF``) and ``STAT_MIT_PRO`` or ``STAT_MIT_VREF``.

A job leaves the table in the cycle after ``vref_done_valid_i`` (or
``quar_done_valid_i``) names its id, because retirements are registered on
arrival. The bank counts as busy for that cycle too. The quarantine hook gets a due job, instead of ``rhm_vref``, only
when ``quar_job_ready_i`` and ``quar_job_take_i`` are both 1, the row is not a
table row and fail-safe is off. In this build ``take`` is 0.

Reduction against jobs in flight
--------------------------------

The tracker subtracts the dispatched count when the decrement arrives, so a
count event that the tracker produced before that, but that reaches the queue
after the dispatch, is stale: it would bring the row back as due and a second
decrement would then remove real ACTs. We therefore reduce every event by the
count of a job in flight of the same bank, row and epoch: an event count
``c >= j`` becomes ``c - j``, which is what the tracker holds once it has
applied the decrement, and an event ``c < j`` is dropped. The comparison is
made against the job table when the event leaves the first register, and the
bank repeats it against the dispatch of that same cycle.

The rule is exact if no event produced after the decrement reaches ``j``. For a
due job that needs ``t_h`` further ACTs of the row while its job is in flight,
which the throttle forbids, and for a proactive job it needs ``j >= slack``
further ACTs, hence the lower limit on proactive dispatch. The rule does not
cover an event that arrives after the job has retired but before the tracker
has applied the decrement (see Limitations).

Throttle
--------

``act_allow_o[b]`` is registered and is low during reset. For each bank we keep:

* ``since``: while the bank has a due slot, a due event arriving or a job in
  flight, the ACTs of any source seen on ``obs_i`` for the bank, starting from
  ``count - threshold + 1`` of each due event that reaches the bank (the
  largest one wins), and from 1 for a proactive dispatch; 0 when nothing is
  pending. The start value is taken before the event is reduced, and a due
  slot keeps the bank pending until the cycle after it leaves, so ``since``
  can only be higher than the exact count,
* ``floor``: the same start value for due events of the bank still in the two
  event registers,
* ``U = unres_gct_i[b] + unres_rcc_i[b]``,
* ``seeds``: ACTs of any source other than ``SRC_INJECT`` seen for the bank
  since it was last idle (no due slot, no job, ``U = 0``, no event of the bank
  in the registers or at the inputs).

act_allow falls in the next cycle when any of these holds:

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - ``max(since, floor) + U >= slack + 1 - 3 - 2 * blast - migration``
     - the slack bound (below); ``blast`` is 2 or 1, ``migration`` is 1 when
       the quarantine is built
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

Let row X reach ``t_h`` with ACT ``a0``. We count X's ACTs after ``a0``.

1. Until X's due event is taken by the queue, all of X's later ACTs are
   unresolved too, because the tracker resolves the ACTs of one row in order,
   and ``a0`` itself is in ``U``. From then on the event's excess
   ``count - t_h`` and every later ACT are in ``since`` (which starts one
   higher) or in ``U``. The event registers are covered by ``floor``, and the
   tracker reports an ACT in ``unres`` from the cycle after it is seen, the
   same cycle in which ``since`` counts it. So at any decision, X's ACTs after
   ``a0`` seen before that cycle number at most ``max(since, floor) + U - 1``.
2. A decision that keeps act_allow high therefore leaves at most
   ``L - 2`` ACTs of X behind it, where ``L`` is the right-hand side of the
   first condition.
3. If the decision in cycle t holds demand, act_allow is low from t+1, the
   scheduler may still issue demand ACTs up to t+3 (``L_ALLOW`` = 2), and the
   observed-stream register in ``rhm_top`` shows them up to t+4. With the
   decision of t-1 covering ACTs seen up to t-2, ACTs seen in cycles t-1 to
   t+4 are not covered: six cycles, so at most 3 ACTs to one rank.
4. ACTs that act_allow never stops: one refresh from the job of each
   neighbor within the blast radius (``2 * blast``; each neighbor is mitigated
   once while X waits, because it would need ``t_h`` more ACTs to become due
   again), and the migration read of X when it is quarantined (1).
   Metadata ACTs to a due table row are held through the due query.

The total is ``L - 2 + 3 + 2 * blast + migration``, which equals
``slack - 1``. ``L`` must be at least 1, or demand is held all the time, and
with ``L = 1`` a bank is held whenever one of its ACTs is unresolved. Hence:

.. list-table::
   :header-rows: 1

   * - Build
     - Minimum slack (``L = 1``)
     - Slack for ``L = 2``
   * - blast radius 2, quarantine built
     - 8
     - 9
   * - blast radius 2, no quarantine
     - 7
     - 8
   * - blast radius 1, quarantine built
     - 6
     - 7

The register rejects a slack below ``rhm_cfg_pkg::SLACK_MIN``, which must be
at least the minimum of the build. The default slack (10) gives ``L = 3`` in
the full build, so an unresolved ACT does not hold its bank at once. A slack
below the minimum is still safe, because ``L <= 0`` holds demand on the bank
at all times.

In builds with PRAC, the front end may suspend an open metadata row burst when
``act_stop_o`` rises, precharging the row and activating it again with a
second metadata ACT once the stop falls. That ACT is not gated by act_allow,
so we count it with the metadata ACTs of item 4: the migration read of X
counts 2 instead of 1 when the quarantine and PRAC are both built, which
raises each minimum slack of that build by one (9 at blast radius 2 and
``L = 1``), and a burst to a table row that becomes due while it is open
counts one extra ACT in the same way. This assumes one suspension per burst.
A row burst lasts a few hundred cycles, and a second stop within it needs a
second alert or a second ``RAAMMT`` crossing of the bank after the RFM's
credit of ``RAAIMT``.

Note that ``a0`` is the ACT that brings the row's count, less the counts of
its jobs already dispatched, to ``t_h``. The tracker applies a decrement some
time after the dispatch, so its own count can pass ``t_h`` while the job is in
flight, as in this case at slack 8: row X is dispatched proactively at count
``t_h - 1``, one more ACT of X is seen before the dispatch but resolved only
after a long miss, and the job's refresh ACTs follow that ACT. The tracker
then counts ``t_h`` for an ACT that the job has already covered, and the
queue reduces the event to 1. That ACT is not ``a0``, and the ACTs after it
count toward the next time X becomes due.

Overflow size
~~~~~~~~~~~~~

A row becomes due either by an ACT that is not a refresh injection (a seed) or
by a refresh ACT of a job in its bank, which extends that job's chain. With
one job in flight per bank only one chain grows at a time. In fail-safe mode
every unseen row is at ``t_h - 1``, so each refresh makes its victim due, and a
mitigated row counts exactly from then on, so it is never due again in the
chain: each row is mitigated at most once per loss and a chain ends. Because
victims are refreshed inner first and the queue serves equal counts oldest
first, each dispatch in a chain adds at most one new due row on its outer side,
and a chain holds at most ``2 * blast + 1`` due rows with its job in flight.

The seed condition bounds the seeds: while act_allow is high, ``seeds <= 1``,
and at most 3 more ACTs (step 3 above) can follow, so a bank never has more
than 4 seeds between two idle points. The capacity is therefore

``CAPACITY = 4 * (2 * BLAST_MAX + 1) + JOBS_PER_BANK = 21``, and
``OVERFLOW_ENTRIES = CAPACITY - QUEUE_ENTRIES = 16``.

Example: blast radius 2, fail-safe, four demand ACTs to distant rows arrive
before act_allow takes effect, so four rows are due. The first job makes its
four victims due (7 due rows), and so do the second, third and fourth (16).
Each later dispatch removes one due row and adds at most one, so the bank
holds at most 16 due rows plus the one being refreshed. The ``mitq_chain_r2``
test runs exactly this case with 81 rows at ``t_h - 1`` around each seed. It
sees 324 mitigations, one per row, and at most 17 due rows at once.

Dispatch never waits for room in the queue, so the chain always drains: every
job retires once its refresh ACTs are seen, and injections run on their own
credits.

Due query
---------

``due_hit_o`` answers ``due_query_i`` of the previous cycle (it is 0 when
``due_query_valid_i`` was 0). It is 1 when the row has a due slot in its bank,
a job in the job table, or a due event in one of the two event registers.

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
     - decrements, one per dispatch, in dispatch order per channel
   * - ``vref_job_*``, ``quar_job_*``
     - jobs; a job may leave before or after its decrement
   * - ``vref_done_*``, ``quar_done_*``
     - retirement by id; the id must be in flight
   * - ``unres_gct_i``, ``unres_rcc_i``
     - unresolved ACTs per bank, counted from the cycle after the ACT is seen
   * - ``fifo_hold_i``, ``prac_hold_i``
     - hold demand on a rank or a bank
   * - ``act_allow_o``
     - registered, one bit per bank
   * - ``due_query_*``, ``due_hit_o``
     - due query, answered in the next cycle
   * - ``log_*``, ``stat_o``
     - one pulse per dispatch; ``STAT_THROTTLE`` in each cycle after one with
       any act_allow low
   * - ``err_o``, ``loss_o``
     - always 0: the unit has no RAM, and no state loss is detected

Victim refresh
--------------

``rhm_vref`` takes one job per cycle into a four-stage pipeline and a table of
``JOB_SLOTS`` entries indexed by job id. The first stage registers the job.
The second maps the aggressor to physical space with the rank's swizzle,
``physical = permute(logical) ^ xor_mask`` where physical bit i is logical bit
``perm[i]``. The third forms the candidates ``p - 1``, ``p + 1``, ``p - 2``,
``p + 2`` in this order (the last two only when ``thr_i.blast2``). A candidate
below 0 or above ``ROWS_PER_BANK - 1`` is skipped. The fourth maps each victim
back through the inverse (logical bit ``perm[i]`` is bit i of
``victim ^ xor_mask``) and writes the table. The inverse permutation is
rebuilt from ``cfg_i`` every cycle, which is enough because the swizzle
changes only while the block is disabled.

Each cycle, one job is chosen round robin among those with a victim not yet
issued, and its first such victim is loaded into the injection register as
``INJ_REF_ROW`` with the logical row. A job of rank r is chosen only while

``(injections of rank r loaded and not yet seen) + fifo_inj_i[r] < INJ_CREDITS``.

The check is registered. It is formed one cycle ahead from our next count and
the tracker's count of this cycle, for both outcomes of this cycle's issue.
An injection is counted from the cycle it is loaded, which is no later than
its acceptance, and leaves our count three cycles after its ACT is seen. The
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

Limitations
-----------

* The reduction rule stops at retirement. If the tracker applies a decrement
  only after the job has retired and a count event of that row produced before
  the decrement arrives in between, the row is dispatched again with the stale
  count and the second decrement removes up to ``j`` real ACTs. This needs a
  decrement that is slower than the whole refresh job.
* Metadata ACTs are not gated. The slack derivation assumes none reaches a
  table row between its ACT ``a0`` and the cycle in which the due query
  covers it, and the seed bound assumes no metadata ACT makes a new seed
  after the seed hold.
* Each bank has its own update logic for 21 slots, so the per-bank compare
  and offer tree are replicated 64 times in the full size.
* Ages saturate at 255 due arrivals, after which rows of equal count and age
  go in slot order.
* The throttle is conservative: ``since`` restarts only when the bank has
  nothing pending, and any second seed between idle points holds the bank.

Verification
------------

The testbenches (``dv/unit/mitq`` and ``dv/unit/vref``) run in the reduced
configuration from random initial state, with assertions on. ``tb_rhm_mitq``
plays the tracker (exact counts per row and epoch, in-order resolution with
random latency and long misses, decrements applied later), the victim
refresh engine (identity adjacency) and a scheduler that issues demand ACTs
on the act_allow value of three cycles earlier, the latest that ``L_ALLOW``
allows, at two cycles between ACTs of a rank. Its oracle counts, for every
row, the ACTs after ``a0`` (as defined above, with a job counted from the
cycle it appears at the job port) until a job of that row retires that was
accepted no earlier than ``a0`` was seen, and fails above ``slack - 1``. ``tb_rhm_vref`` checks every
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
   * - ``mitq_reset``
     - reset in mid-traffic, a due event offered as reset ends
   * - ``vref_*``
     - random permutations and identity, both blast radii, bank edges, eight
       jobs sharing victims, exhausted credits, reset in mid-traffic
