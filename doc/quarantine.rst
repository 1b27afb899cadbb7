Quarantine and remap
====================

The quarantine moves a hammered row X out of its location P into a slot S of
the quarantine region, so that the activations stop reaching P's neighbors.
rhm_quar copies the row through the 8 KiB copy buffer and records the move in
two pointer tables in DRAM, the forward table FPT (row to slot) and the
reverse table RPT (slot to row). rhm_remap translates every host request with
a keyed Bloom filter per half and a pointer cache, and walks FPT on a cache
miss. This document gives the rules that keep every request on the location
that holds its data, across moves, walks, filter clears and resets. The rules
were checked with the Murphi model ``model/migration.m``, and several of them
were added after traces of that model showed the simpler rule failing.

Slots, halves and epochs
------------------------

The region has two halves of 40,960 slots. In epoch e, migrations take slots
in order from half e mod 2, and a full half refuses further migrations (the
row is then mitigated by victim refresh). During epoch e+1 the engine drains
the other half by reading its RPT entries and returning every occupant to its
home row, so a row comes back only in the next epoch. When the drain finds no
occupant left, the half's filter is cleared and re-keyed, and the half can
take migrations again. A half that is not drained and cleared when its turn
comes takes no migrations.

The engine runs one move at a time, because the copy buffer holds one row. A
migration (home to slot), an onward move (slot to slot, for a row hammered in
quarantine) and a return (slot to home) all follow the same steps. The drain
of a half starts only when the engine is idle, so every move into the half
has written its pointers before the drain reads them.

After a warm start the epoch restarts at half 0, and every half that still
holds a row is drained before it takes a migration, because the epoch in which
its rows arrived is not known.

Steps of a move
---------------

A move of row X from P to S runs as follows. For a return, S is X's home row.

.. list-table::
   :header-rows: 1

   * - Step
     - Action
     - Waits for
   * - 1 Hold
     - rhm_remap parks every new request to X and every request to X that
       reaches a compare point (see below). A walk of X in flight is marked
       to be discarded.
     - no request to X left in the three pipeline stages
   * - 2 Copy read
     - P is read as one row burst into the copy buffer. The front end
       performs it after every earlier request-path transfer to P.
     - the read data
   * - 3 Copy write
     - The buffer is written to S as one row burst.
     - its acknowledgement
   * - 4 RPT
     - RPT[S] := X, in both copies. Skipped for a return.
     - both acknowledgements
   * - 5 FPT
     - FPT[X] := S in both copies, or cleared in both copies for a return.
     - both acknowledgements
   * - 6 Install
     - The pointer cache entry of X is written (slot S, or negative for a
       return) and X's bit is set in the filter of S's half (not for a
       return, whose bits stay until the half is cleared).
     - nothing
   * - 7 Release
     - The hold is dropped and the parked requests of X leave, oldest
       first, addressed to S.
     - no request that read the filter before step 6 left in the first stage
   * - 8 Old RPT
     - If P is a slot, RPT[P] is cleared in both copies.
     - both acknowledgements
   * - 9 Victims
     - The victims of P are refreshed once.
     -

Pointer writes and their acknowledgements may complete in any order, and
rhm_meta may hold any of them for a long time because its table row is due.
The order of steps 4, 5 and 8 is what makes a reset safe at every point: FPT
never names a slot before both copies of that slot's RPT entry name the row,
and an RPT entry is cleared only after both copies of FPT have moved away
from it. Until the release, P and S hold the same data, so a warm start may
pick either.

Pointer tables
--------------

FPT has one 4-byte entry per row (valid and a 17-bit slot), and RPT one
4-byte entry per slot (valid and a 23-bit home row). Each table is stored
twice, in different banks. An entry is written with a byte mask, so writes to
different entries of one line do not interact. rhm_meta never has two
requests to one line outstanding.

.. list-table:: When each entry changes
   :header-rows: 1

   * - Entry
     - Set
     - Cleared
   * - RPT[S]
     - step 4 of a move into S, both copies
     - step 8 of the move out of S (onward or return), both copies
   * - FPT[X]
     - step 5 of a migration or onward move, after both RPT[S] acknowledgements
     - step 5 of a return, before the release

Cold and warm start
-------------------

A cold start writes both copies of both tables empty before requests are
accepted.

A warm start keeps DRAM. After a reset, rhm_meta issues nothing until
``meta_idle_i`` is high, so every pointer write and copy that the front end
had accepted before the reset has landed. The engine then reads both copies
of RPT and, for every row X that an RPT entry names in either copy, decides
where X lives:

* the primary FPT entry of X decides;
* if it names a slot, that slot's RPT entry must name X in at least one copy,
  and otherwise the warm start has found a table fault and ends in fail-safe
  mode with a fatal interrupt (the protocol above never leaves this state);
* if it is empty, X is at home.

The engine then repairs the tables in two rounds. First both copies of FPT[X]
are written with the decision. After both are acknowledged, both copies of
the chosen slot's RPT entry are written with X, and every other RPT entry
that names X is cleared in both copies. The RPT repairs come last because an
RPT entry naming X is what brings X into the next scan if a reset cuts the
repair short. When every repair is acknowledged, the filters are rebuilt from
the kept entries, the pointer cache starts empty, the halves that hold rows
are marked for draining, and only then does ``req_ready_o`` rise.

After a warm start, every row's two FPT copies agree, every slot's two RPT
copies agree, FPT[X] = S exactly when RPT[S] = X, every row in a slot has its
bit in that half's filter, and the location that the tables name holds the
row's latest data. The model checks exactly this when the warm start ends.

Requests that were inside the block at the reset (in the pipeline, parked or
held) are lost. Transfers already accepted by the front end are performed as
usual.

The reset also loses the epoch, so the warm start cannot tell whether a half
that is empty was drained earlier in the current refresh window. Whether such
a half may take migrations at once, or only after the next epoch boundary, is
for the epoch specification to settle, and the model does not check it.

Remap ordering
--------------

A request is accepted in cycle t, when the first stage hashes its row with
each filter's key and reads both filters. A Bloom-negative request leaves in
cycle t+1. A positive one looks up the pointer cache in the next two stages
and, on a hit, leaves in cycle t+3. On a miss it parks and starts a walk of
FPT (primary copy). Every request to one row must leave in arrival order,
and the following rules keep it so.

1. A Bloom-negative request is compared against the held and parked rows in
   its first cycle. A positive request is compared when its cache result is
   known. Because all requests to one row take the same path while the
   filters stay unchanged, they meet the compare in arrival order.
2. A row counts as parked while it has a walk in flight (a discarded one
   included) or parked requests. A request that meets a held or parked row
   parks behind the row's earlier requests, also when its cache lookup hit.
3. The compare in the first stage also sees a row that the cache stage parks
   in the same cycle. When a negative and a positive request leave in the
   same cycle, the older leaves first.
4. The hold parks the requests to X that are already in the pipeline when
   the move starts, at their compare point, instead of letting them leave for
   P. The engine issues the copy read when none of the three stages holds a
   request to X.
5. The hold is dropped one cycle after the filter and cache writes of the
   install step, so that a request that read X's old filter bit in the same
   cycle still meets the hold.
6. Parked requests of a row leave one at a time from the head of its queue,
   and the row stays in the compare until its queue is empty.
7. A walk that was in flight when a move of its row started returns no
   translation. The row's parked requests wait for that response before they
   leave, so a late response can never be taken for a newer walk.

Clearing a filter
-----------------

A filter reads negative from the cycle its clear starts, and it is re-keyed
when the clear ends. A row that was returned home can still have its bit in
the drained half's filter, so a request to it may be positive (three cycles)
while the next request to it, after the clear has started, is negative (one
cycle) and would leave first. To avoid this, rhm_remap drops ``req_ready_o``
before the clear and starts the clear only when the two pointer-cache stages
are empty and the first stage holds no positive request. ``req_ready_o``
rises again in the cycle after the clear starts. A request parked for a walk
when the clear starts is protected by rule 2.

Decisions taken while modeling
------------------------------

.. list-table::
   :header-rows: 1

   * - Decision
     - Why
   * - FPT is written only after both copies of RPT[S] are acknowledged
     - With the two written together, FPT[X] = S can land while RPT[S] is held
       in rhm_meta. After a reset the scan finds no entry for S, and X's
       requests go home while FPT names S.
   * - The warm start repairs both copies of both tables for every row that
       RPT names
     - Otherwise a copy that landed alone before the reset (the RPT or FPT
       mirror) stays stale.
   * - FPT repairs before RPT repairs
     - A reset between the rounds otherwise leaves a row that no RPT entry
       names, with one stale FPT copy that no later scan visits.
   * - Positive requests meet the hold at their cache result
     - A hold applied in the first stage parked a later request ahead of an
       earlier one still in the cache stages.
   * - The hold is dropped one cycle after the install
     - Dropped in the same cycle, a request that had read the old filter
       bit went home while X's data was already in S.
   * - Hits park behind a parked row
     - Otherwise a hit that arrives after a walk has filled the cache can leave
       ahead of the requests still waiting for that walk.
   * - A discarded walk keeps the row parked until it returns
     - Needed so that a response is never matched to a newer walk.
   * - Requests inside the block are lost at a reset
     - The interface does not yet say what happens to them.
   * - An occupied half is drained after a warm start before it takes a
       migration
     - The epoch of its rows is lost with the reset.

Model
-----

``model/migration.m`` checks the rules above with 2 home rows, 1 slot in
each half, at most 2 host requests outstanding, and data values of one bit
that every write inverts. Its checks are:

* ownership: every request reaches a location that holds its row's latest
  data, and when a warm start ends the tables agree as described above;
* data: every read returns the last write to its row that was accepted before
  it;
* order: requests to one row leave rhm_remap in arrival order;
* progress: from every state, a state in which no request is outstanding and
  the engine is idle can be reached, and no reachable state is stuck.

A message that a state does not expect is an assertion failure. Constants in
the model bring back the plan's versions of the two review cases and the
simpler rules that the table above rejects, each of which fails.

The model leaves out the following, so the RTL tests must cover them:

* errors: parity, uncorrectable or poisoned responses, the retry on the
  mirror, time-outs and fail-safe mode;
* victim refresh, ``act_allow_o``, the tracker and admission control (a
  migration may start whenever the half has a free slot);
* more than one slot per half, so onward moves within one half are not
  covered;
* moves of the second row, and writes to it (it is read only, and shares
  filter bits with the first row under the key of half 1);
* pointer-cache evictions, which the constant ``EVICTIONS`` adds for a run
  longer than five minutes (walks of a quarantined row still happen after
  every warm start without them);
* the time taken by the engine, which may act between any two clocks of
  the pipeline, and backpressure on ``req_o`` or the metadata port;
* the walk read and its response, taken in one step, and the warm-start
  reads, taken in one step after ``meta_idle_i``;
* requests to the reserved region.

Directed tests
--------------

Each trace of the model that failed became a directed test in
``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``migration_pointer_order.txt``
     - FPT lands while RPT[S] is held in rhm_meta, then a reset
   * - ``migration_onward_reset.txt``
     - the same during an onward move, where the warm start drops RPT[P]
   * - ``migration_warm_rpt_mirror.txt``
     - only the RPT mirror lands before a reset, and the warm start reads the
       primary only
   * - ``migration_warm_fpt_mirror.txt``
     - only the FPT mirror lands before a reset, and no RPT entry names the
       row
   * - ``migration_warm_repair_reset.txt``
     - a second reset during the warm-start repair
   * - ``migration_bloom_clear.txt``
     - a filter clear lets a read overtake a write to the same row
   * - ``migration_unhold_same_cycle.txt``
     - the hold dropped in the cycle of the filter write
   * - ``migration_hold_order.txt``
     - the hold applied in the first stage reorders two requests
