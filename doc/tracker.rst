Epoch tracker and group-count table
===================================

The tracker front end has two units. ``rhm_epoch`` counts refreshes, decides
where an epoch ends, watches REF postponement and keeps the fail-safe level.
``rhm_gct`` counts every ACT in its group counter or, for the table rows and
their neighbors, in an exact per-row counter, and hands ACTs of hot groups to
``rhm_rcc``. Both run
on ``clk_i`` with the asynchronous active-low ``rst_ni``. Cycle numbers below
count clock edges. An input is "seen in cycle t" when it is sampled at the
edge that ends cycle t, and a register output that changes at that edge is
"high from cycle t+1".

rhm_epoch
---------

Refresh counting and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every bank has a refresh counter. A REFab seen in cycle t adds one to every
bank of its rank, and a REFsb adds one to bank ``ba`` of every bank group of
its rank. A REF is not counted when its rank is in self-refresh in cycle t.
A bank whose counter reaches the target stops counting. If in cycle b every
bank has reached the target, counting the REFs seen from the last boundary
cycle up to cycle b-1, then cycle b+1 is a boundary cycle: ``boundary`` is
high for that one cycle, ``epoch`` shows the incremented number from that
cycle on, and ``STAT_EPOCH`` pulses with it. The REFs of the boundary cycle
count for the new epoch, and two boundary cycles are never adjacent.

The target is ``cfg.refs_per_epoch``, read at each REF of a bank, so a change
applies from the next REF of each bank. A value of 0 is taken as 1. The
register is a plain REF count: in fine-granularity mode (``cfg.fgr``), where a
32 ms window holds 16,384 REFs, software programs 16,384 for the default
window. ``cfg.fgr`` has no other effect here.

For example, in the reduced size (two bank groups of two banks) with a target
of 2, a REFab seen in cycle 10 brings every bank of its rank to 1, and REFsb
with ``ba`` 0 in cycle 12 and ``ba`` 1 in cycle 14 bring them to 2. If the other
rank has already reached the target, cycle 16 is the boundary cycle.

Hold for the cache's scrub
~~~~~~~~~~~~~~~~~~~~~~~~~~

In fail-safe mode a REF is not counted from a boundary cycle until the
row-count cache's scrub pass for that boundary has ended. The cache reports
``LOSS_RCC`` when a boundary comes before its pass is done, and in fail-safe
mode that report would drop the seen state once more and start the
victim-refresh chains over (see "Fail-safe state" below). A REF counted in
cycle t can end the epoch in cycle t+2, and the cache reports the overrun
in cycle t+3. The REF is therefore not counted when ``failsafe`` is high in
cycle t and either ``cache_scrub_i`` was high in cycle t-1 or one of cycles
t-2 to t was a boundary cycle. The scrub level comes through a flop and
rises in the second cycle after a boundary, and the boundary cycles cover
the gap. Outside fail-safe mode every REF counts as before.

Holding REFs only makes an epoch longer. Counts only grow until the
boundary, so an estimate that was at or above a row's true count in the
shorter epoch stays at or above it, and a row becomes due at the same count.
The held REFs still refresh the device and restart the postponement timer,
but they are lost for the epoch count, like the REFs of a bank that has
reached the target. So an epoch in fail-safe mode can take more than
``refs_per_epoch`` REFs. The cache gives its scrub at least every fourth
cycle, so a pass ends within 4 x ``RCC_SETS`` cycles of the cycle in which
the cache sees the boundary (128 cycles in the reduced size, 2,048 in the
full size), and ``RCC_SETS`` cycles later when the boundary falls in the
cache's sweep after reset. At the nominal tREFI (2,340 cycles at 600 MHz)
a rank loses at most one REF per epoch to the hold.

For example, in the reduced size with a target of 2 and REFs 8 cycles
apart in fail-safe mode, a boundary in cycle b makes the cache scrub from
cycle b+2 for 32 to 128 cycles. The REFs of those cycles are not counted,
and the next boundary follows the second REF after the pass, where without
the hold it would come in cycle b+16 and overrun the pass.

Self-refresh and power-down
~~~~~~~~~~~~~~~~~~~~~~~~~~~

SRE and SRX set and clear ``self_refresh[rank]``, PDE and PDX set and clear
``power_down[rank]``, each from the cycle after the command. Both levels are
0 after reset.

REF postponement
~~~~~~~~~~~~~~~~

DDR5 lets the scheduler postpone at most ``postpone_max`` REFs, so no more
than L = (``cfg.postpone_max`` + 1) x ``cfg.trefi`` cycles may pass between
two REFs of a rank outside self-refresh. Each rank has a timer that restarts
at every REFab or REFsb of the rank, and is held at its start while the rank
is in self-refresh, while ``cfg.enable`` is 0 and while ``cfg.trefi`` is 0, so
SRX starts a fresh interval. The last cycle p in which the timer restarted is
taken as a REF. If no REF of
the rank is seen in cycles p+1 to p+L and the timer runs in every cycle up to
p+L+1, ``ERR_REF_POSTPONE`` pulses in cycle p+L+2, once per gap. Pulses of
both ranks in one cycle merge into one.

Fail-safe state
~~~~~~~~~~~~~~~

``failsafe`` is high after reset. A loss report (any bit of ``loss_i``) in
cycle l raises it from l+1, and ``ERR_FAILSAFE`` and ``STAT_FAILSAFE`` pulse in
cycle l+1. ``STAT_FAILSAFE`` also pulses once for the reset entry, in the
second cycle after reset. The level falls from the cycle after the second
boundary cycle that follows the last loss or reset (a boundary in the cycle of
a loss does not count). ``cold_boot_exit_i`` in cycle c clears it from c+1
only if no loss has been seen since reset, so it ends the reset fail-safe and
never one caused by a loss.

``failsafe_entry`` tells the tracker to drop its seen state (see "Fail-safe
mode and the seen state" below). It pulses in the second cycle after reset
and in cycle l+1 for a loss in cycle l while ``failsafe`` is low in cycle l.
A loss while ``failsafe`` is already high only extends the mode, with one
exception for ``LOSS_RCC``, described next.

Because of the hold for the cache's scrub, ``LOSS_RCC`` in cycle l can find
``failsafe`` high only when the completing REF of its boundary (cycle l-1)
was counted in cycle l-3 with the level still low, and a loss in cycle l-3,
l-2 or l-1 then raised it. After a loss in cycle l-2 or l-1 the entry's drop
comes in the boundary cycle or the cycle after it, and it already covers
the cache's loss, because every group counted after it takes the careful
case in the new epoch. After a loss in cycle l-3 the entry's drop comes one
cycle before the boundary, and groups counted in that cycle would keep
aliased cached counts. So ``failsafe_entry`` also pulses in cycle l+1 for
``LOSS_RCC`` in cycle l while ``failsafe`` is high, unless it pulsed in
cycle l or l-1. The seen state is then dropped twice for one entry, three
cycles apart, and at most twice.

Fail-safe mode is the answer to a loss whose rows we cannot name. A loss that
names its rows stays local to them (see "Errors in the arrays" below for the
tracker, and the row-count cache's document for the cache). The global mode
is entered in these cases:

.. list-table::
   :header-rows: 1

   * - Cause
     - Report
     - Why the loss is global
   * - reset, unless ``COLD_BOOT`` is written
     - (reset)
     - the arrays hold arbitrary values after power-up, and after a warm reset
       the counts of the last epoch are gone for every row
   * - a tracker scrub pass not finished by the next boundary
     - ``LOSS_GCT``
     - entries the pass did not reach may alias the new epoch anywhere in the
       rank
   * - an operation dropped at a full tracker event FIFO
     - ``LOSS_GCT``
     - asserted never to happen (see "Event queues and credits"), so it is
       given no local treatment
   * - a row-count cache scrub pass not finished by the next boundary
     - ``LOSS_RCC``
     - cached counts of any row may alias the new epoch
   * - a mitigation slot word with a parity error
     - ``LOSS_MITQ``
     - the word no longer names the due rows of its bank
   * - a pointer line bad in both copies
     - ``LOSS_PTR``
     - the location of the rows it maps is not known

Errors that name their rows are counted in ``STAT_LOSS_LOCAL`` instead, and
``STAT_FAILSAFE`` counts the entries to the global mode.

The global mode keeps the estimate above the true count when no count is
known, and it is costly. The first ACT of every group takes the careful case,
so every row that is activated becomes due at once and its refresh ACTs make
its neighbours due in turn. Metadata ACTs start chains just as demand ACTs
do. After a reset on the default build the quarantine's cold start writes the
pointer rows of every bank before the first request is accepted, so every
bank chains, and act_allow stays low on a bank while its chain runs (see the
mitigation specification, act_allow). A chain runs through its bank until
every row is mitigated or the next boundary comes. At the boundary the groups
already seen count from zero, so a refresh of a victim in such a group no
longer makes it due and the chain stops there. Only a victim in a group not
yet seen takes the careful case and carries the chain on. Fail-safe mode
ends at the second boundary, and no chain grows past it. A later loss while
the mode is on extends it, but it keeps the seen state, and the hold for
the cache's scrub keeps a boundary from overrunning the cache in the mode,
so a chain never runs again through rows it has already mitigated (except
after the second drop of an entry, above). The queue's overflow is sized on exactly this (see the mitigation
specification, Overflow size).

``top_ecc_chain`` (``make test``, second simulator, seed 1) measures this in
the reduced configuration, after a reset without a cold-boot exit, with the
cold start and then one demand ACT to bank 1, and with epochs of 64 REFs
(149,760 cycles). The test stops at the second boundary because chains
across whole banks, in all eight banks at once, would take about 1.7 million
cycles, longer than the second simulator can run within the test's time
limit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Banks 0 and 2 to 7
     - Bank 1
   * - Rows mitigated
     - 662 to 726 each
     - 1,512
   * - Last injected ACT, cycles after reset
     - 149,970 to 150,206 (first boundary)
     - 300,043 (second boundary)
   * - act_allow low, of 295,423 cycles watched
     - 125,358 to 125,594
     - 275,405

In all, 6,356 rows were mitigated with 25,548 injected ACTs (4.02 per row),
and the chains of bank 1 took 198.4 cycles per row from reset. Every bank was
seeded by the cold start, so no bank was idle. After the chains, demand at
0.127 ACTs per cycle saw act_allow low on no cycle.

Bank 1 chains twice. Its cold start seeds a chain from the table rows, as in
every bank, and that chain holds act_allow low on the bank until the first
boundary, so the demand request to row 4,000 waits until then. Its ACT
comes in the second epoch, still in fail-safe mode, to a group not yet seen.
It takes the careful case and starts a second chain, which runs through
groups 28 to 34 until the second boundary.

An earlier form of the test, on the build without both and with epochs of
768 REFs, let one chain cross the whole of bank 1 alone: 8,192 rows, 4.03
injected ACTs and 192.5 cycles per row.

At full size the 64 banks chain at once. At 198 cycles and 4.02 injected
ACTs per row they would need 1.3 injected ACTs per cycle, but every refresh
takes an ACT and a PRE on a command bus of one command per cycle, so the
subchannel gives the chains at most 0.5. A bank then covers a row in about
515 cycles, which is about 37,000 of its 131,072 rows by the first boundary,
19.2 million cycles (32 ms) after reset. That is about 2.4 million rows and
9.6 million injected ACTs in all, with demand held on every bank for the
whole epoch. This is an estimate from the reduced figures, not a
measurement.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``obs_valid_i``, ``obs_i``
     - in
     - REFab, REFsb, SRE, SRX, PDE, PDX; other commands are ignored
   * - ``cfg_i``
     - in
     - ``refs_per_epoch``, ``trefi``, ``postpone_max``, ``enable``
   * - ``cold_boot_exit_i``
     - in
     - one-cycle pulse from the cold-boot register
   * - ``loss_i``
     - in
     - loss reports of every unit
   * - ``cache_scrub_i``
     - in
     - high while the row-count cache's scrub pass of either rank runs
   * - ``epoch_o``
     - out
     - epoch number, boundary pulse, fail-safe, self-refresh and power-down levels
   * - ``err_o``, ``stat_o``
     - out
     - ``ERR_REF_POSTPONE``, ``ERR_FAILSAFE``, ``STAT_FAILSAFE``, ``STAT_EPOCH``

rhm_gct
-------

Organization
~~~~~~~~~~~~

Each rank has its own pipeline and its own 1R1W arrays. The entry array holds
one word per group of the rank (``GROUPS_PER_RANK``), followed by one word per
table row of every bank of the rank (``TABLE_ROWS x BANKS_PER_RANK``) and one
word per table neighbor of every bank (``NEIGHBOR_ROWS x BANKS_PER_RANK``). A
word is an epoch bit, a hot flag and a ``COUNT_W``-bit count. A second array
holds one "seen" bit per entry, packed 64 to a word, with a careful flag and
the low two bits of an epoch number beside them (see "Errors in the arrays").
A flop per seen word says whether that word is valid. In the full size a rank
has 41,088 entries and 642 seen words, in the reduced size 784 entries and 13
seen words. Both arrays are SECDED-protected (the wrappers' ``ECC`` option),
which adds 5 check bits to an entry and 8 to a seen word.

A row is a table row when ``table_base <= row < table_base + TABLE_ROWS``.
Its entry is ``GROUPS_PER_RANK + bank x TABLE_ROWS + (row - table_base)``.
Neighbor k of the rank (see below) has entry ``GROUPS_PER_RANK +
BANKS_PER_RANK x TABLE_ROWS + bank x NEIGHBOR_ROWS + k``. Any other row uses
the entry of its group, ``bank x GROUPS_PER_BANK + row / GROUP_ROWS``. The
table rows and the neighbors are the exact rows.

Exact rows
~~~~~~~~~~

A table row must never wait for the row-count cache, because the cache itself
waits on due table rows (see the metadata document, "Due table rows").
Victim refresh of a table row must therefore reach only rows whose ACTs are
counted here, and never queue in the RCC stream. We make this true by counting
exactly every row that ``rhm_vref`` can name as a victim of a table row.

The swizzle of a rank maps ``physical = permute(logical) ^ xor_mask``. The
registers keep ``table_base`` aligned to ``TABLE_ROWS`` and require every
physical bit below ``TABLE_IDX_W`` to take a logical bit below
``TABLE_IDX_W`` (so the other physical bits take the other logical bits).
Then the table rows, which share every logical bit from ``TABLE_IDX_W`` up and
take every value of the bits below, map to the rows that share every physical
bit from ``TABLE_IDX_W`` up and take every value below. That is one aligned
physical block of ``TABLE_ROWS`` rows, starting at B, the physical image of
``table_base`` with its low ``TABLE_IDX_W`` bits cleared. A victim lies
within ``BLAST_MAX`` of its aggressor in physical space, so the victims of the
table rows that lie outside the block are B - 1, B - 2, B + TABLE_ROWS and
B + TABLE_ROWS + 1, less those outside ``0 .. ROWS_PER_BANK - 1``. Mapped back
through the inverse swizzle, these are the table neighbors of the rank, in
that order (``NEIGHBOR_ROWS`` = 4). Neighbor k keeps its place in that order,
so a neighbor outside the bank leaves its entry unused. They are the same for
every bank of the rank and are always counted for ``BLAST_MAX``, whatever the
blast radius. No
neighbor maps back into the table region, because the block is the whole
image of the region.

For example, in the reduced size with the identity swizzle the table is rows
8,064 to 8,191, and the neighbors are 8,063 and 8,062. The bank ends above the
table. With ``xor_mask`` bit 12 set instead, the table's block is physical
rows 3,968 to 4,095, and its neighbors are physical 3,967, 3,966, 4,096 and
4,097, which are logical 8,063, 8,062, 0 and 1.

The restriction refuses some device maps, for example a part whose internal
row bit 3 comes from address bit 8 at full size (``perm[3] = 8``). Such a
part cannot be described, and the block must not be enabled for it. The
registers document lists the rule.

``rhm_gct`` computes the neighbors of each rank in two register stages from
the static configuration, which changes only while the block is disabled, and
the enable follows the last static write by more cycles than that. The
registers reset to the neighbors of the reset configuration, which the
register file holds after the same reset, so an ACT in the first cycle after
reset is counted in the right entry. An ACT to
an exact row is counted in its entry, goes to the table queue and never to the
RCC, whatever its source. A neighbor's ACT does not count in its group, so the
group's count may be lower by the neighbor's ACTs than with the neighbor
counted there. This is correct, because the group count only bounds the rows
it covers.

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

The pipeline has a fixed latency and never stalls. An ACT seen on ``obs_i``
in cycle t is issued at once, reads its entry and seen word in cycle t+1, is
counted in cycle t+2, and writes and queues its result in cycle t+3. The
SECDED correction of both words sits in the counting cycle, after the array
read. It is counted with the ``epoch`` and thresholds (``thr_i``) of cycle t+2,
and in fail-safe mode when ``failsafe`` is high in cycle t or in cycle t+2.
The level of cycle t travels with the ACT, so an ACT seen in fail-safe mode is
counted in it even when a cold-boot exit ends the mode while the ACT is in the
pipeline. The level of cycle t+2 still counts, so an ACT that meets a
fail-safe entry in its counting cycle takes the careful case as well. ACTs to one rank are at least two cycles apart, so at least every other
cycle of a rank is free, and a free cycle goes to a waiting decrement or to
the scrub. The two take turns while both wait. An operation in its counting
cycle sees the results of the two operations ahead of it through forwarding,
so ACTs, decrements and scrub writes to one entry in consecutive slots act
in issue order.

The epoch of an ACT is fixed by the observed order: an ACT seen before the REF
that completes an epoch is the last of that epoch. ``rhm_epoch`` raises the
boundary two cycles after that REF is seen (``EPOCH_LATENCY``), and the count
takes the epoch of cycle t+2 (``GCT_COUNT_LATENCY``), so the two agree. For
example, with the completing REF seen in cycle 102, the boundary is cycle 104,
an ACT seen in cycle 101 is counted in cycle 103 in the old epoch, and one
seen in cycle 103 is counted in cycle 105 in the new one. If a stage is added
to this pipeline, ``GCT_COUNT_LATENCY`` in ``rhm_cfg_pkg`` must be raised with
it (the ``CountLatency`` assertion fails otherwise). The epoch and thresholds
then pass through ``GCT_EPOCH_DELAY`` registers to the counting cycle, so the
ACT is still counted with those of cycle t+2, and so does the seen flush of a
late scrub, which belongs to the new epoch. The fail-safe level is not
delayed. A check stage that took the epoch of cycle t+3 once made the ACT seen
right before the completing REF count as the first of the new epoch
(``top_epoch_edge_act``), and the reference model then found a due row that
the block never had.

.. list-table:: Timing of an ACT seen in cycle t
   :header-rows: 1

   * - Effect
     - Cycle
   * - ``STAT_ACT`` pulse
     - t+1
   * - ``fifo_meta_o``, ``fifo_inj_o`` include it
     - from t (combinationally in t)
   * - ``unres_o`` includes it
     - from t+1
   * - counted, with the epoch and thresholds of this cycle
     - t+2
   * - RCC operation or count event queued, and the reports of its counting
       (``STAT_HOT_GROUP``, ``ERR_GCT_PARITY``, ``STAT_RAM_CORRECTED``,
       ``STAT_LOSS_LOCAL``)
     - t+3, pulses in t+4
   * - ``rcc_valid_o`` or ``cnt_valid_o`` at the earliest
     - t+4
   * - a cold ACT leaves ``unres_o`` and the credit counts
     - from t+4
   * - a queued ACT leaves them
     - from the cycle after its last handshake

While ``cfg.enable`` is 0, ACTs are ignored.

Counting rules
~~~~~~~~~~~~~~

An entry is trusted when its seen bit is set, it has no uncorrectable error,
its seen word has none either, and its epoch bit equals ``epoch[0]``. An entry
that is not trusted reads as count 0, not hot, except in the careful case
below. The careful case applies to an ACT when the entry is seen but has an
uncorrectable error, when its seen word has one, or when the entry is not seen
and either the ACT is counted in fail-safe mode (see above) or its seen word
is careful (see "Errors in the arrays"). Let n be the trusted count and
``near_due`` be t_h - 1.

.. list-table:: ACT to a group row
   :header-rows: 1

   * - Case
     - Output, in ACT order per rank
     - Entry written
   * - careful
     - ``RCC_INIT`` (init ``near_due``), then ``RCC_INC``
     - hot
   * - hot and trusted
     - ``RCC_INC``
     - unchanged
   * - n + 1 >= t_g
     - ``RCC_INIT`` (init t_g)
     - hot, count t_g
   * - otherwise
     - none, the ACT is resolved
     - count n + 1

Every RCC operation carries ``epoch[0]`` of the counting cycle. The test
against t_g uses ``>=``, so a threshold lowered at a boundary never leaves a
group counting past it.

An ACT to an exact row writes n + 1, or ``near_due`` + 1 in the careful case,
saturating at ``COUNT_MAX``, and queues a count event with that count, the
global bank, the row, the full epoch number, ``exact`` set, and ``table_row``
set for a table row. ACTs to exact rows never reach the RCC.

A decrement (``dec_i``) names an exact row and the id of its job. It is
applied when the entry is trusted and ``dec.epoch`` equals the epoch of the
counting cycle. The count becomes max(n - amount, 0), and if that changes it,
a count event with the new count is queued. Otherwise the decrement changes
nothing, and an event with ``ack_only`` set, count 0 and ``dec.epoch`` is
queued instead. Either event sets the bit of the job's id in ``ack``, so the
queue learns in the order of the row's events when the decrement has taken
effect (see the mitigation document, Reduction against jobs in flight).
Events of ACTs have ``ack`` clear. A decrement is accepted
into a one-entry buffer (``dec_ready_o`` is low while it is full) and enters
the pipeline in a later free cycle. A decrement is ordered after every ACT
seen up to the cycle of its handshake. It is only issued while the table
queue has room for it without reaching its own watermark. The level of the
RCC queue never refuses it.

Epoch bit and scrub
~~~~~~~~~~~~~~~~~~~

An entry whose epoch bit differs from ``epoch[0]`` reads as zero, so a
boundary resets every counter at once. The scrub keeps a bit from two epochs
ago from looking current: from each boundary, and from reset, it walks every
entry of the rank once and rewrites an entry that is stale or not seen as
count 0 in the current epoch. A seen entry with an uncorrectable error is left
for its next ACT.

The scrub takes every free cycle of its rank, and at least every other one
while a decrement waits. ACTs leave at least every other cycle free, so a
pass ends within 4 x entries cycles of the boundary: 164,352 cycles (274 us
at 600 MHz) in the full size and 3,136 in the reduced size. An epoch of 8,192
REFs is about 19 M cycles at the nominal tREFI, and still 1.4 M cycles if
every REF came tRFC (177 cycles) after the last, so the pass takes under 12%
of the shortest possible epoch. The tRFC windows alone are enough, because a
REF leaves the rank without ACTs for 177 cycles, of which the scrub gets at
least 88, and 41,088 entries take about 470 REFs. If a boundary comes while a
pass is still running (an epoch shortened by configuration, for example in
tests), entries of that rank may alias. The rank then drops its seen state
in the boundary cycle itself, before any such entry is counted, and
``LOSS_GCT`` pulses in the next cycle. In fail-safe mode the rank keeps its
seen state and only reports the loss. Every seen entry was then counted after
the last drop, and an entry that aliases holds the count and hot flag of an
earlier epoch, which can only raise the estimate above the row's true count
in the new epoch, because that count starts at zero at the boundary.
Dropping the state there would put every row that a fail-safe chain has
already mitigated back in the careful case, and with a late pass at every
boundary the chains would grow from every due row and job in flight at each
of them. In the reduced size,
``refs_per_epoch x trefi`` must exceed 3,136 cycles, and ``refs_per_epoch``
must be at least 9. The second rule covers postponed REFs, which the
scheduler may issue tRFC apart after a burst of demand, so that an epoch
lasts only ``refs_per_epoch`` x 177 cycles and the scrub gets about 88 free
cycles per REF. The test ``top_cov_loss_gct`` breaks it on purpose with two
REFs per epoch.

Fail-safe mode and the seen state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

"Not seen since the loss" is tracked by the seen bits. Every ACT sets the
seen bit of its entry with a read-modify-write of the seen word. The valid
flops of all seen words are cleared at once in every cycle in which
``failsafe_entry`` is high (rhm_epoch pulses it on each entry to fail-safe,
and in one case a second time, see "Fail-safe state"),
and in the cycle after we report an overflow. A late scrub pass outside
fail-safe mode clears them for its own rank only, as described above. An invalid word reads as all zero, and the next ACT
to it writes it with only its own bit set. The operation counted in the
clearing cycle already sees the cleared state, and its own bit stands.

In fail-safe mode an ACT to an entry that is not seen takes the careful case.
A group becomes hot with every row at t_h - 1 and the ACT's row reaches t_h,
and a table row starts at t_h - 1 and this ACT brings it to t_h. The entry is
then seen and counts normally, so a group is initialized once per loss. Out of
fail-safe, an entry that is not seen reads as zero. That is correct, because
fail-safe lasts until the second boundary after the loss, so the current
epoch began after the last ACT that such an entry could hold.

Between our own loss report and the rise of ``failsafe`` two cycles later,
unseen entries still read as zero. The few entries counted in those cycles
become unseen again when the rising fail-safe level clears the seen state,
so their next ACT takes the careful case.

A loss reported while fail-safe is already on keeps the seen state, because
an entry seen since the last drop holds a count that the new loss leaves
intact:

.. list-table::
   :header-rows: 1

   * - Later loss
     - Why the seen entries still hold their counts
   * - ``LOSS_GCT``
     - a late scrub in fail-safe mode leaves only entries whose count can be
       too high (see "Epoch bit and scrub"), and an overflow drops the seen
       state by itself
   * - ``LOSS_MITQ``
     - the lost slots held rows whose counts stay in the tracker, so a lost
       due row is still at or above t_h and its next ACT makes it due again
   * - ``LOSS_PTR``
     - the tracker counts rows by address, whatever the pointer tables say
   * - ``LOSS_RCC``
     - not so: cached counts of any row may alias the new epoch, and a group
       already seen would reach t_g and leave such a row at its aliased count.
       The hold on REFs keeps this loss out of fail-safe mode except right
       at its entry, and there the seen state is dropped in or after the
       boundary cycle, so every group takes the careful case at its first
       ACT of the new epoch

An entry seen between a first loss and a second drop for a cache loss
therefore takes the careful case at its next ACT. This holds for a row whose job is already
in flight. Take a table row that became due after the first loss and whose
job is dispatched at count 241 (T_H 240), just after the cache loss. The
job's decrement is ordered before the row's next ACT and finds the entry not
seen, so it is dropped. That ACT takes the careful case and writes 240,
whatever the entry held, and the row is due again. Once the first job has
retired, the row gets a second job, and its decrement brings the count to 0.
We accept the extra job, which costs one mitigation per row and cache loss,
the same as a row with no job in flight. After a second pointer-line loss,
as in ``top_cov_ptr_loss``, the entry stays seen and the decrement of the
first job applies.

Reset
~~~~~

The arrays are not reset and hold any value after power-up. The seen valid
flops are reset, so every entry starts unseen, and the block starts in
fail-safe mode, so the first ACT to every entry takes the careful case and
the stored epoch bit and count are never used. Errors in entries that are not
seen, corrected or not, are ignored, and the scrub pass that starts at reset
rewrites those entries without reporting them. After a cold-boot exit, unseen entries
read as zero, which is the count of a group not activated since power-up.

While ``rst_ni`` is low, ``dec_ready_o``, ``rcc_valid_o`` and ``cnt_valid_o`` are
low and ``obs_i`` is ignored. An ACT in the first cycle after reset is counted,
and ``dec_ready_o`` rises in the second cycle. ``rhm_epoch`` leaves reset with
epoch 0, ``failsafe`` high and both levels of every rank low.

Event queues and credits
~~~~~~~~~~~~~~~~~~~~~~~~

Each rank has two FIFOs of ``EVT_FIFO_DEPTH`` entries: the RCC queue for
hot-group ACTs and the table queue for the count events of exact rows. A
careful group ACT takes one RCC queue entry and is sent as ``RCC_INIT`` then
``RCC_INC``. Exact rows go through their own queue, so a stalled
``rcc_ready_i`` never holds them back.

Each queue has its own occupancy: its FIFO and every operation in the
pipeline headed for it (a decrement or an ACT to an exact row for the table
queue, any other ACT for the RCC queue). ``fifo_hold_o`` is registered and
high while, in the cycle before, the RCC queue's occupancy was at or above
``EVT_FIFO_WATERMARK`` or the table queue's at or above
``TABLE_FIFO_WATERMARK``. With a depth of 32 the two watermarks are 15 and
11. When ``fifo_hold_o`` rises in cycle h, the occupancy that crossed was at
most one below its watermark in cycle h-2, which includes ACTs seen up to
cycle h-3. The scheduler can still send demand ACTs seen in cycles h-2 to h+4
(our report, the act_allow register, L_ALLOW and the input register), which
is at most four ACTs to one rank. The credits keep at most ``META_CREDITS``
metadata ACTs in our custody, ``INJ_CREDITS`` injected ACTs of ordinary jobs
and ``TABLE_INJ_CREDITS`` (2) of table-row jobs. Decrements are refused from
two below the table queue's watermark, and only by that queue.

Injected ACTs get a reserve of twice their credits (``INJ_RESERVE`` and
``TABLE_INJ_RESERVE``). The scheduler still performs the injections it
accepted before a reset of the block alone, and their ACTs arrive after the
reset while rhm_vref, which left reset with no injection in flight, may
already have issued its own. We assume that a block reset does not come
again before the injections accepted before the last one have been
performed, which takes a few microseconds. Refreshes of table rows reach only
exact rows, so their ACTs never enter the RCC queue, and its worst case stays
14 + 4 + 4 + 8 = 30 of 32. Every source can reach the table queue, so its
watermark is lower by ``TABLE_INJ_RESERVE``: 10 + 4 + 4 + 8 + 4 = 30 of 32.
Neither FIFO can overflow. An overflow would drop the operation and raise
``ERR_EVT_OVERFLOW`` and ``LOSS_GCT``, and it is asserted never to happen.

``fifo_meta_o`` and ``fifo_inj_o`` count the ACTs of source ``SRC_META`` and
``SRC_INJECT`` from the cycle they are on ``obs_i`` until they are resolved.
``fifo_inj_exact_o`` counts the injected ACTs to exact rows in the same way.
``unres_o[bank]`` counts ACTs from the cycle after they are seen until they
are resolved: a cold ACT after counting, an ACT to an exact row when its count
event is taken, a hot-group ACT when its last RCC operation is taken.

Errors in the arrays
~~~~~~~~~~~~~~~~~~~~

A single-bit error in an entry or a seen word is corrected in the read data,
and the operation that read the word writes it back corrected. An ACT writes
both words anyway. A decrement or the scrub writes a corrected word back as it
was read, unless it writes a new value there. ``STAT_RAM_CORRECTED`` pulses
once per operation. Words that the operation does not use are left alone:
an entry that is not seen, because the scrub rewrites it, and a seen word that
is not valid. Words taken from the forwarding registers carry no error.

A double-bit error is detected, not corrected, and only the entries that the
word covers are put in the careful case. In the careful case a group is
treated as hot with every row at t_h - 1: its ACT is sent as ``RCC_INIT`` with
t_h - 1 followed by ``RCC_INC``, so the ACT's row reaches t_h and is due, and
every other row of the group starts at t_h - 1. A table row is counted from
t_h - 1 and this ACT brings it to t_h. No row can hold more than t_h - 1
counted ACTs in an epoch without being due, so t_h - 1 covers whatever the lost
word held, and the estimate never falls below the true count. A row that was
already due keeps its pending mitigation.

* An uncorrectable entry that is seen takes the careful case at its next ACT,
  which writes it anew. Until then a decrement of it is dropped, which only
  leaves the count high, and the scrub leaves it alone.
* An uncorrectable seen word no longer says which of its 64 entries are seen.
  The operation that reads it writes it back empty, with the careful flag set
  and the low two bits of ``epoch`` stored beside it, and an ACT sets its own
  bit in the same write and takes the careful case. Until the second boundary
  after that epoch, every entry of the word that is not seen takes the careful
  case at its next ACT, as in fail-safe mode. The window ends where fail-safe
  mode would end, for the same reason: from then on an entry that is still not
  seen had no ACT in the current epoch. The next write of the word after the
  window (by an ACT, or by the scrub, which writes it back for this) clears
  the flag, so the stored epoch bits cannot alias an epoch four later.

In both cases ``ERR_GCT_PARITY`` pulses at every read of the bad word,
``STAT_LOSS_LOCAL`` pulses once when its entries are put in the careful case,
and ``LOSS_GCT`` stays low. For example, in the full size a seen word covers
64 groups of one bank, 8,192 rows. After a double-bit error in it, the first
ACT to each of those groups in the rest of the epoch and in the next one
starts the group at t_h - 1 in the row-count cache, while the other 32,704
groups of the rank count on as before.

Ports and reports
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``obs_valid_i``, ``obs_i``
     - in
     - ACTs of every source
   * - ``epoch_i``, ``thr_i``, ``cfg_i``
     - in
     - ``epoch``, ``boundary``, ``failsafe``; ``t_h``, ``t_g``; ``enable``,
       ``table_base``, ``swizzle``
   * - ``rcc_valid_o``, ``rcc_ready_i``, ``rcc_op_o``
     - out, in, out
     - RCC stream per rank, in ACT order
   * - ``cnt_valid_o``, ``cnt_ready_i``, ``cnt_o``
     - out, in, out
     - count events of exact rows per rank, in order per row
   * - ``dec_valid_i``, ``dec_ready_o``, ``dec_i``
     - in, out, in
     - decrements of exact rows of both ranks
   * - ``fifo_meta_o``, ``fifo_inj_o``, ``fifo_inj_exact_o``, ``fifo_hold_o``
     - out
     - credits and hold, per rank
   * - ``unres_o``
     - out
     - unresolved ACTs per bank
   * - ``ram_inject_i``
     - in
     - ``RAMI_GCT`` for group-entry writes, ``RAMI_TABLE`` for table-entry
       writes, ``RAMI_SEEN`` for seen-word writes

.. list-table::
   :header-rows: 1

   * - Report
     - Pulse
   * - ``STAT_ACT``
     - every ACT taken
   * - ``STAT_HOT_GROUP``
     - every ``RCC_INIT`` queued
   * - ``ERR_GCT_PARITY``
     - a seen entry or a valid seen word read with an uncorrectable error by an
       ACT, a decrement or the scrub
   * - ``STAT_RAM_CORRECTED``
     - an operation that read a corrected seen entry or valid seen word, once
       for both
   * - ``STAT_LOSS_LOCAL``
     - an ACT that takes the careful case for an uncorrectable error, and a
       decrement or scrub that empties an uncorrectable seen word
   * - ``ERR_EVT_OVERFLOW``
     - an operation dropped at a full FIFO
   * - ``LOSS_GCT``
     - an overflow, or a scrub pass not finished by the next boundary

Pulses of the two ranks in one cycle merge into one.
