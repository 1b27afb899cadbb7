Design review
=============

Reviewers who had no part in the plan worked concrete cases through it step
by step (operations meeting on the same state, full queues, errors and resets
in mid-operation) and recomputed its budgets, reporting only faults they
could show with a failing case. A second round worked further cases through
the plan as fixed by the first.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A write to X is already in rhm_remap's pipeline or output register
       when the move of X starts. Only new requests are held, the copy read
       goes out first, and the write lands in the old location after the
       copy.
     - critical
     - The hold covers every stage and the output register, the copy read
       waits until no request to X is left in rhm_remap, and held requests
       are released only after the copy and the pointer writes are
       acknowledged.
     - ``model/migration.m``
   * - DR-02
     - A migration into half A is in flight at an epoch boundary. The drain
       of A reads its RPT entry before it is written, finds A empty and
       clears the filter, so X is in no filter and its slot is reused.
     - critical
     - A half is drained only after every migration into it has written its
       pointers.
     - ``model/migration.m``
   * - DR-03
     - Walks of rows whose FPT entries share a table row activate that row
       again and again, act_allow cannot stop them, and the table row passes
       its slack while its refresh waits. RCT write-backs and refresh
       injections into a full tracker FIFO do the same.
     - critical
     - A metadata request to a due table row waits until the row's
       mitigation takes effect. The block's own ACT sources run on credits
       against a reserved part of the tracker FIFO.
     - ``meta_directed`` (due table-row hold), ``gct_credits``, ``top_dr03``
   * - DR-04
     - X was quarantined from P. Proactive refreshes of P's neighbors
       activate P until P is due, and the engine then copies P's stale data
       over X's live copy.
     - critical
     - Dispatch checks what a due location holds. An empty home row or slot
       gets victim refresh. A migration also refreshes the victims of the
       location it leaves.
     - ``top_q_quar_hammer``, ``top_q_half_double``, ``quar_hammer``
   * - DR-05
     - A bank has four pinned due rows, and two rows at T_H - 1 miss in the
       RCC and both turn due. The sixth is dropped, returns one ACT later and
       ends the epoch at T_RH/2, so its victim reaches T_RH across a
       boundary.
     - major
     - act_allow counts unresolved ACTs as possible due rows, and a due row
       that finds no room goes to a per-bank overflow that keeps the bank
       throttled and is never dropped.
     - ``mitq_chain_r1``, ``mitq_chain_r2``, ``mitq_bound``, ``top_dr05``
   * - DR-06
     - A demand write to P waits in the front end for act_allow, act_allow
       waits for the migration of P, and the copy read is ordered behind the
       write, so the bank is never released.
     - critical
     - The front end opens a row for a marked copy burst with an ACT of
       source metadata, which act_allow does not gate, and completes the
       earlier transfers to that row inside that activation.
     - ``top_q_dr06``, ``quar_dr06``, and ``model/migration.m`` for the
       ordering part
   * - DR-07
     - Held requests are released to slot S, a write lands in S, and the
       block is reset before RPT[S] is written. The warm start finds S empty,
       requests go to the stale home, and S is later reused.
     - critical
     - Both copies of RPT[S] and FPT[X] are written and acknowledged before
       release, the old RPT entry is cleared last, and a warm start lets FPT
       decide between RPT entries naming one row.
     - ``model/migration.m``, see also R2-2
   * - DR-08
     - An RCT read with tag 5 is outstanding when the block alone is reset. A
       new request reuses tag 5 and receives the old response.
     - critical
     - After reset rhm_meta issues nothing and discards responses until
       ``meta_idle_i`` reports that the front end holds none of its requests.
     - ``meta_reset`` and ``top_dr08``
   * - DR-09
     - V has 478 activations from A over two epochs when the block is reset.
       In fail-safe mode only demand ACTs make rows due, so 22 victim
       refreshes of A bring V to 500.
     - critical
     - In fail-safe mode every group not seen since the loss is hot with each
       row at T_H - 1, so the first activation from any source makes a row
       due, and the refresh chain is bounded by one mitigation per row.
     - ``gct_failsafe``, ``top_dr09``
   * - DR-10
     - With act_allow low on every bank, refresh injections and metadata ACTs
       still arrive and the tracker FIFO overflows. Separately, mitigating
       one due row whose victims are at T_H - 1 makes two rows due while
       freeing one queue entry.
     - critical
     - Credits for the block's own ACT sources, table-row ACTs that bypass a
       FIFO head stalled on the RCC, and a queue overflow sized from the jobs
       in flight per bank, which dispatch limits.
     - ``gct_credits``, ``gct_table``, ``mitq_chain_r2``, ``top_dr10``
   * - DR-11
     - The GCT and RCC as one-port macros need a read and a write per ACT, so
       they run at half the rate of the observed stream and the scrub has no
       slot.
     - critical
     - GCT, table counters and RCC are split by rank and use 1R1W arrays.
       Two cycles between ACTs to one rank leave a free read and write slot
       every other cycle, and the scrub uses tRFC.
     - ``gct_throughput``, ``rcc_full_rate``, ``top_dr11``
   * - DR-12
     - Self-refresh on one rank stretches an epoch past 35 ms while the other
       rank is attacked, more than 40,960 migrations fill a half, and the
       allocation pointer wraps onto occupied slots.
     - major
     - Allocations are counted per half and a full half refuses migrations.
       The bound is stated per epoch.
     - ``top_q_dr12``, ``quar_full_half``
   * - DR-13
     - 20,000 migrations in each of two epochs need 34 ms of copying once the
       returns are counted, so a half is not drained in time and the
       quarantine stops every other epoch.
     - major
     - Admission control from the REF count, with returns included in the
       bound (18,750 sustainable migrations per epoch).
     - ``top_q_dr13``, ``quar_admission``
   * - DR-14
     - A pointer-cache fill or a filter write takes the port of a one-port RAM
       when a request needs it, so the request leaves after 2 or 4 cycles
       instead of 1 or 3.
     - minor
     - 1R1W filters and cache, req_ready dropped in the cycle before a
       maintenance read, a moved row kept in the compare until its filter
       bit and cache entry are written, and a filter being cleared reads as
       negative.
     - ``model/migration.m`` for the compare and clear rules, ``top_q_latency``
       for the latency

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A miss is served from T_G while the row's own write-back is still
       queued.
     - critical
     - A miss is served from T_G only when no write to its line is queued or
       outstanding other than the initializing writes. Otherwise it waits for
       those writes and reads the line.
     - ``rcc_wb_behind_init`` and ``rcc_smoke`` (``model/rcc_pipeline.m`` is
       too small to reach it)
   * - R2-2
     - X moves on from slot P to slot S. RPT[S] and FPT[X] are written
       together, RPT[S] is held in rhm_meta because its table row is due,
       FPT[X] = S lands, and the block is reset. The warm start drops RPT[P]
       because FPT names S, finds RPT[S] empty, leaves X in no filter and
       sends X's requests to its stale home. A reset between the two FPT
       copies likewise leaves the mirror stale.
     - critical
     - FPT is written only after both copies of RPT[S] are acknowledged. The
       warm start makes both copies of FPT and RPT agree for every row that
       an RPT entry names, FPT first, before requests are accepted.
     - ``model/migration.m`` (passes; fails with ``PLAN_POINTER_ORDER`` or
       ``PLAN_WARM_START``), ``migration_pointer_order``,
       ``migration_onward_reset``, ``migration_warm_rpt_mirror``,
       ``migration_warm_fpt_mirror``, ``migration_warm_repair_reset``,
       ``quar_reset_steps``, ``top_q_reset_warm``
   * - R2-3
     - The block's own activations continue at RAAMMT and during PRAC
       back-off.
     - major
     - The interface gains ``act_stop_o``, a per-bank stop of ACTs of every
       source, used at RAAMMT and in back-off, and a front end may suspend a
       row burst for an RFM, whose extra ACT the minimum slack counts.
     - ``top_prac_raammt``, ``top_prac_burst``
   * - R2-4
     - The due-row overflow is sized without the victims left by refresh
       jobs that have finished.
     - critical
     - The overflow is sized for complete chains: at most four seeds per bank,
       each with 2 x blast radius + 1 due rows, inner victims first, plus the
       job in flight (16 overflow entries per bank).
     - ``mitq_chain_r1``, ``mitq_chain_r2``
   * - R2-5
     - Row X was returned home and its bit is still in the drained half's
       filter, with a negative cache entry. A write to X accepted at t is
       positive, hits and leaves at t+3. The clear starts at t+1, so a read
       of X accepted at t+1 is negative and leaves at t+2, ahead of the
       write.
     - critical
     - Before a filter starts to read as negative, req_ready is dropped
       until the pointer-cache stages are empty.
     - ``model/migration.m`` (passes; fails with ``PLAN_BLOOM_CLEAR``),
       ``quar_hammer`` (the ``migration_bloom_clear`` trace), ``top_q_bloom_clear``
   * - R2-6
     - A metadata write that timed out lands late and overwrites newer
       counts.
     - critical
     - After a write time-out rhm_meta keeps the tag and line reserved and
       issues nothing to that line until the late response arrives or it has
       seen ``meta_idle_i`` high with the port quiet. The RCC counts the line
       as t_h - 1 meanwhile.
     - ``meta_late_write``

Table-row mitigation
--------------------

DR-15 was found in simulation after the plan had been fixed. Its fix changes
the architecture, so the fix was reviewed in the same way before its RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - After a block reset or any fail-safe entry, every bank's RCT row is due
       at its first ACT. The cache's head write to that row waits in
       rhm_meta, so the cache takes no tracker operation, the injected ACTs
       queued for it hold every injection credit, and the row's job never
       issues its refreshes. The row stays due until the next boundary, or
       for good.
     - critical
     - The mitigation of a table row never depends on the cache or on another
       job's injections. The tracker counts the table rows and every row
       that their refresh can reach exactly, under a swizzle rule, and never
       sends their ACTs to the cache. Table rows have their own summary,
       dispatch lane, job ids and injection credits, their decrements are
       refused only by the table queue's own level, and the time from due to
       retirement is bounded and asserted (``table_lane_progress``). In
       PRAC builds ``rhm_prac`` loads a waiting refresh-row injection after
       every RFM, so at most one RFM goes ahead of it, and the bound counts
       that wait.
     - ``top_dr08_rcc``, ``top_ecc_chain``, ``top_q_ptr_errors``,
       ``gct_table``, ``mitq_*``, ``regs_random``, ``top_sched_late``,
       ``top_sched_rfm``

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - Id
     - Failing case of the proposed fix
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R3-1
     - A table neighbor is an exact row but not a table row. With one flag
       per slot either its decrement goes to the cache and its exact count
       never falls, or it is held like a table row and brings the DR-15 cycle
       back, or it uses the table lane and its outer victims overflow the
       cache's queue.
     - critical
     - Three slot classes: table row (table lane, decrement to the exact
       counters, seen by the due query), neighbor (other lane, decrement to
       the exact counters, ignored by the due query), ordinary row.
     - ``gct_table``, ``top_ecc_chain``
   * - R3-2
     - A due table row that is not its bank's top slot never reaches the
       lane: the summary shows an older ordinary row, which waits for the
       bank's job, which waits on the cache.
     - critical
     - A second registered summary per bank over the table-row slots feeds
       the lane, one table job in flight per bank.
     - ``top_dr08_rcc``, ``mitq_*``
   * - R3-3
     - Every source can reach the table queue, so 14 + 4 + 4 + 8 plus the
       lane's own injections exceed its 32 entries, and decrements that are
       never refused have no bound.
     - major
     - Each queue has its own occupancy and watermark (15 and 11), the hold
       rises on either, and decrements are refused from two below the table
       queue's watermark only.
     - ``gct_credits``, ``gct_table``
   * - R3-4
     - The swizzle rule refuses real device maps, for example physical bit 3
       from address bit 8 at full size.
     - major
     - None in this design. The rule is kept and stated as a restriction of
       the programmable swizzle in the registers and tracker documents.
     - ``regs_random``
   * - R3-5
     - Metadata ACTs are seeds that act_allow does not stop. After a reset
       their chains come on top of the four demand seeds and fill a bank's
       21 slots.
     - major
     - The overflow keeps room for the chains of ``META_CREDITS`` metadata
       seeds (41 slots per bank), and DR-17 enforces it.
     - ``top_q_ptr_errors``, ``mitq_chain_r2``
   * - R3-6
     - ``SWZ_PERM`` is not checked as a permutation, so a repeated index sends
       a table row's victim outside the exact rows.
     - minor
     - ``CTRL.ENABLE`` is refused unless every rank's indices form a
       permutation.
     - ``regs_random``
   * - R3-7
     - The due query held every table row of a bank, so the cache waited for
       the whole chain through the table region, not for one job.
     - minor
     - The due query compares the queried row with the table-row slots of
       its bank.
     - ``top_dr08_rcc``

Decrements and metadata grants
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-16
     - A decrement reaches the tracker after its job has retired, and a count
       event of the row made before the decrement is taken after the
       retirement. The queue no longer reduces it, dispatches the row again
       on the stale count, and the second decrement removes real ACTs. A
       metadata response slower than the refresh job is enough.
     - critical
     - Decrements carry their job's id, and the tracker acknowledges each one
       in its count stream, in the event that first includes it. The queue
       keeps a retired job of the current epoch in its table, reducing the
       row's events, until the acknowledgement leaves the first event
       register. A job of an earlier epoch leaves at retirement, because the
       tracker drops its decrement.
     - ``mitq_dec_late``, ``mitq_bound``, ``mitq_bound_slow``, ``gct_table``,
       ``rcc_dec_race``, ``rhm_fv_mitq``
   * - DR-17
     - Metadata ACTs are not held by act_allow, and nothing bounds the
       metadata seeds of a bank. More live chains than ``META_SEEDS`` fill
       the bank, its next due event waits in the park, and while the park
       stopped the intake, a job of the full bank whose injection credit
       was held by an ACT behind the park never retired: act_allow stayed
       low and the parked row was never mitigated.
     - major
     - A row-opening request of the walk, the copy engine or the table
       initializer waits while its bank lacks room for one more chain, from
       a registered per-bank room of the queue. The cache is exempt, because
       every injection credit waits on it. It starts at most
       ``RCT_DRAM_ROWS`` chains in a bank per drop of the seen state, which
       the overflow size does not count (1 reduced, up to 16 at full size,
       open). Events that need no new slot in
       a full bank pass the park, and later events of the parked row merge
       into it, so a full bank stops the intake only for a due row that
       has no slot there.
     - ``meta_room``, ``mitq_park_credit``, ``mitq_park``,
       ``top_meta_seed_room``
   * - DR-18
     - A metadata request granted to a table row before the row becomes due
       reaches the device after it, and its ACT is not in the slack bound.
       Up to ``META_CREDITS`` row-opening requests of a rank can be
       outstanding to one table row, and each client can be granted one
       more on a due answer from before the row's due event reached the
       queue.
     - major
     - A table row is due at ``t_h - META_EARLY_ACTS`` (8, the credits and
       one grant per client), so these ACTs fall within the row's own count
       below ``t_h`` and ``SLACK_MIN`` stays. Where ``t_h`` is at most 8 the
       threshold stops at 1 and the throttle limit is lowered by the rest.
       The model follows the same rule, and ``table_due_early`` checks it
       in ``rhm_mitq``. Due table rows are dispatched oldest first, so that
       one due below ``t_h`` does not wait behind a fail-safe chain that
       makes rows due at ``t_h``.
     - ``top_meta_early_grant``, ``top_q_warm_fpt_lost``, ``model_unit``

Losses in fail-safe mode
------------------------

DR-19 was found from the overflow's sizing argument after the plan had been
fixed.

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - Epochs shorter than the cache's scrub in fail-safe mode make the cache
       report ``LOSS_RCC`` at every boundary, and each report dropped the
       seen state. Every due row and job in flight then started its chain
       over, so a run of such losses could fill a bank past the overflow's
       size, stop the intake at a chain's outer victim and leave the bank
       full for good when its job needed a credit held behind that event: a
       hang and a lost mitigation.
     - major
     - In fail-safe mode ``rhm_epoch`` counts no REF from a boundary until
       the cache's scrub pass has ended, and the cache gives its scrub at
       least every fourth cycle, so the hold lasts about 4 x ``RCC_SETS``
       cycles after each boundary. A cache loss in the mode then comes only from a loss in the
       cycle that counts the completing REF, and only that case drops the
       seen state a second time (mitigation document, Limitations).
     - ``top_loss_rcc_chain``, ``epoch_failsafe``, ``rcc_scrub_gap``
