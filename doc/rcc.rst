Row-count cache
===============

``rhm_rcc`` keeps the per-row counts of hot groups. The counts live in the
row-count table (RCT) in DRAM, one byte per row, and the cache holds the ones
in use. Each rank has its own cache, pipeline, miss entries and write slots, so
the two ranks never wait on each other except for the metadata request queue
and the response register that they share. A row's count is touched by three
kinds of operation: an increment for an ACT (``RCC_INC``), the initialization
of its group (``RCC_INIT``), and a decrement from dispatch. Every count that an
operation produces is sent to ``rhm_mitq`` as a count event.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item, per rank
     - Full
     - Reduced
     - Formal
   * - Sets x ways (``RCC_SETS`` x ``RCC_WAYS``)
     - 512 x 8
     - 32 x 8
     - 2 x 2
   * - Miss entries (``MISS_ENTRIES / NUM_RANKS``)
     - 16
     - 8
     - 2
   * - Write slots (8 when a rank has 8 or more miss entries, else 4)
     - 8
     - 8
     - 4
   * - Count-event FIFO
     - 4
     - 4
     - 4

A cache entry holds a valid bit, the epoch bit of its count, a dirty bit, a
careful bit (see Errors), a tag and the 8-bit count, 25 bits in the full size.
Each way is one ``rhm_ram_1r1w`` of ``RCC_SETS`` words with ``ECC`` set, so
every entry has its own SECDED check bits (6 in the full size). The set of row ``row`` in rank-local bank
``bank`` is ``row[SET_W-1:0]`` XOR the bank placed in the top set bits
(``({bank, SET_W zeros} >> RBANK_W)`` cut to ``SET_W`` bits), and the tag is
``{bank, row[ROW_W-1:SET_W]}``. The rows of one RCT line therefore sit in
different sets. In the full size, row 0x1234 of bank 3 is in set
0x034 XOR 0x030 = 0x004.

RCT address
-----------

The count of row ``row`` of bank (rank, bg, ba) is byte ``row mod 64`` of the
line

* rank, bg, ba: those of the row,
* DRAM row: ``cfg.table_base + RCT_ROW_OFFSET + row / 8192``,
* column: ``(row / 64) mod 128``.

A DRAM row of the table holds the counts of 8,192 rows (``ROW_BYTES * 8 /
COUNT_W``), so the full size uses 16 table rows per bank. A group of 128 rows
covers two lines (``GROUP_LINES``). In the formal size a line holds more rows
than a bank has, and a group covers four bytes of it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, active-low asynchronous reset
   * - ``epoch_i``
     - in
     - ``epoch`` (its bit 0 tags counts) and ``boundary``, the first cycle of a new epoch
   * - ``thr_i``
     - in
     - ``t_h``; t_h - 1 is the value of a lost count
   * - ``cfg_i``
     - in
     - ``table_base``
   * - ``op_valid_i``, ``op_ready_o``, ``op_i``
     - in, out, in
     - one ``rcc_op_t`` stream per rank from ``rhm_gct``
   * - ``cnt_valid_o``, ``cnt_ready_i``, ``cnt_o``
     - out, in, out
     - one ``cnt_evt_t`` stream per rank to ``rhm_mitq``
   * - ``dec_valid_i``, ``dec_ready_o``, ``dec_i``
     - in, out, in
     - decrements, for the rank in ``dec.bank``
   * - ``meta_req_valid_o``, ``meta_req_ready_i``, ``meta_req_o``
     - out, in, out
     - ``meta_creq_t`` requests to ``rhm_meta`` (client ``CLIENT_RCC``)
   * - ``meta_rsp_valid_i``, ``meta_rsp_ready_o``, ``meta_rsp_i``
     - in, out, in
     - ``meta_crsp_t`` responses, in any order
   * - ``unres_o``
     - out
     - per global bank, ACTs accepted whose count event has not been accepted
   * - ``ram_inject_i``
     - in
     - ``multi`` and ``single`` of class ``RAMI_RCC``, with ``bit_pos``, go to
       every way RAM
   * - ``scrub_o``
     - out
     - high while the scrub pass of either rank runs, from flops
   * - ``err_o``, ``stat_o``, ``loss_o``
     - out
     - one-cycle pulses of ``ERR_RCC_PARITY``, ``ERR_RCT_LINE``, ``STAT_RCC_HIT``,
       ``STAT_RCC_MISS``, ``STAT_RAM_CORRECTED``, ``STAT_LOSS_LOCAL`` and
       ``LOSS_RCC``; every other bit is 0

All handshakes are valid/ready. ``op_ready_o`` and ``dec_ready_o`` depend on the
valid and data of the same port in the same cycle. ``cnt_valid_o``,
``meta_req_valid_o`` and ``meta_rsp_ready_o`` come from flops.

The cache sees ``epoch_i`` and ``thr_i`` through a register, one cycle late.
This is safe because the GCT counts an ACT of the new epoch before it hands
it over, so no operation of the new epoch can reach the last stage in that
cycle. Below, "the epoch" is this registered copy.

Reset
-----

While ``rst_ni`` is low no ready is high, and ``meta_req_valid_o`` and
``cnt_valid_o`` are low. After reset the cache writes every set invalid, one set
per cycle, and takes no operation or decrement until that sweep is done, so
``op_ready_o`` and ``dec_ready_o`` first rise ``RCC_SETS`` cycles after reset
ends. ``meta_rsp_ready_o`` rises in the second cycle after reset. Nothing
depends on the initial contents of the RAMs. A reset drops every count in the
cache and every request in flight without reporting it, because ``rhm_epoch``
enters fail-safe mode at reset anyway.

After the sweep the cache is empty and runs as after any boundary, with the
epoch (0) and thresholds it sees on its inputs: every miss entry and write
slot is free, no late report is pending, the count-event FIFO is empty and
``unres_o`` is 0. It takes GCT operations from then on at the rates below;
the GCT counts every ACT from the first cycle after reset and holds the
operations in its FIFO meanwhile (``fifo_hold_o`` holds demand if the FIFO
fills, see ``doc/tracker.rst``). A response to a request sent before the
reset carries a tag that no request has outstanding, or the tag of a new
request (the request then takes the stale answer, and its own answer is
dropped later as a stray): either way no miss entry or write slot stays
busy. The ``t_h`` of the previous epoch, which late reports carry, is 0 until
the first boundary after reset, and no operation of an earlier epoch can
reach S2 before it, because the GCT and the cache leave reset together.

The GCT leaves reset in fail-safe mode, so the first ACT of every group
reaches the cache as an ``RCC_INIT`` with t_h - 1 followed by its ``RCC_INC``.
Each such initialization needs ``GROUP_LINES`` write slots, and S0 takes no GCT
operation while its rank lacks them. The writes leave through ``rhm_meta``,
which holds every request of ours behind one whose table row is due
(``doc/meta.rst``). While that row waits for its mitigation the slots stay
full and the cache takes no operation, and the ACTs it has not taken stay
counted in the GCT FIFO and in ``unres_o``. In ``top_dr08`` this lasts from a
few hundred cycles after a reset of the block alone until the next boundary,
about 37,000 cycles.

Operations
----------

Let c be the row's current count. Counts saturate at 255 (``COUNT_MAX``) and at
0.

.. list-table::
   :header-rows: 1

   * - Operation
     - Count afterwards
     - Count event
     - Memory traffic
   * - ``RCC_INC``
     - c + 1
     - (row, c + 1)
     - a read of the row's line on a miss
   * - ``RCC_INIT`` with ``init_value`` v
     - every row of the group becomes v, except rows cached or in flight, which
       keep their own counts
     - (row, v), for the row of the op
     - ``GROUP_LINES`` writes of v, without a read
   * - decrement by a, ``dec.epoch`` equal to ``epoch``
     - max(c - a, 0), or t_h - 1 when the miss is served from t_h - 1
     - (row, new count)
     - a read of the row's line on a miss
   * - decrement of another epoch
     - unchanged
     - none
     - none

An operation whose ``epoch_bit`` is not ``epoch[0]`` when it reaches the last
pipeline stage belongs to the previous epoch. Its ACT was seen in that epoch
and counts there, so that the estimate never falls below the true count in
any epoch (see ``doc/mitigation.rst``: the queue keeps a due row of an
earlier epoch and dispatches it with its own epoch):

* An ``RCC_INC`` whose row is still held by a cache entry of the previous
  epoch bit (valid, not yet scrubbed or replaced, not uncorrectable) adds one to
  that entry, which keeps its epoch bit, and sends the event (row, c + 1) with
  the previous epoch number.
* Any other ``RCC_INC`` of the previous epoch sends the event (row, t_h') with
  the previous epoch number, where t_h' is the ``t_h`` in force before the
  boundary: the row is reported due in its epoch. This over-estimate stands for
  a count the cache no longer holds (the row missed, its miss entry was
  dropped, or its entry was scrubbed or replaced).
* An ``RCC_INIT`` of the previous epoch writes nothing and sends no event:
  its value is ``t_g`` or ``t_h - 1`` of that epoch, below t_h', so it makes
  no row due. Its ACT is taken off ``unres_o``.
* A decrement of the previous epoch is dropped, as below. Its ``dec.epoch`` is
  compared with the epoch in S2, which the cache registers one cycle late, so
  a decrement taken in the cycle before a boundary is dropped too. This only
  leaves the count high.

No increment is dropped without an event. The cache never checks that an
``RCC_INC`` follows the ``RCC_INIT`` of its group. A row whose count is in no
line written in this epoch is read from whatever the RCT holds.

The event carries the global bank, the row, the count, the full epoch number
of the cycle it was made in, and ``table_row`` 0. ``RCC_INIT`` keeps the cached
counts because the GCT sends a second ``RCC_INIT`` for a hot group only after it
lost the group's state, and then the cache's own counts are exact.

The write of an initialization has data v in every byte and a byte mask of the
group's rows in that line (all ones when a group covers whole lines). A
write-back has the count in every byte and a mask with the row's one byte.

Hits and misses
---------------

A row is cached when a way of its set holds its tag, is valid, and has the
epoch bit of the operation. An entry with the other epoch bit counts as empty.
An increment or decrement that hits changes the count in place and makes the
entry dirty.

A miss is handled by the first rule that applies:

1. The row is in a miss entry. The operation is merged into the entry.
2. The set is careful (see Errors). The miss is served from t_h - 1 at once,
   without a read.
3. The line has writes in the write slots (queued or not yet acknowledged).
   If the only one is an initialization or repair of this epoch whose mask
   covers the row, the miss is served from its value at once, without a read.
   If the only pending write is a repair still waiting for a slot (see Errors),
   the miss is served from t_h - 1. A repair waits from the cycle after its
   failed read response is taken, also while its owner entry still waits for
   its fill, until it is placed in a write slot. Otherwise a miss entry is
   allocated that waits until those writes are acknowledged and then reads the
   line.
4. Another miss entry of this epoch owns a read of the line that has not been
   answered. The new entry shares that read.
5. A new miss entry reads the line.

A miss served from a write is placed in the cache at once, dirty, like a fill.
When the read comes back, every entry waiting on it takes its row's byte, one
entry per cycle, and fills the cache through the pipeline. A filled row gets
``min(255, max(base - D, 0) + I)``, where base is the byte read, D the sum of
the decrement amounts merged into the entry (saturating at 255) and I the
number of merged increments, and one event reports it. Decrements are taken
off the stored count before the increments are added, so a decrement never
cancels an increment that arrived while the line was in flight. When base is
at least D this equals applying the operations in order.

A fill or a miss served from a write takes a way: the first way with no entry
of this epoch, else the first clean way, else the next way of a rotating
pointer. A dirty entry of this epoch that is replaced is written back.

Rule 3 is the fix for a case the review raised. Row Y is served from T_G while
its group's initializing write is outstanding, counts up, is evicted, and its
write-back queues behind the initialization. Without the fix its next miss is
served from T_G again and its increments are lost. With it the miss waits for
the write-back and reads the line (test case ``rcc_wb_behind_init``).

A decrement whose miss is served from t_h - 1 (rules 2 and 3) leaves the count
at t_h - 1. That value stands for a count we lost, which may be above it, and
taking the dispatched amount off it could leave the row below its true count.

Ordering and hazards
--------------------

Each rank's pipeline has three stages. S0 picks an operation and reads the set
from every way. S1 compares the tags, and looks the row up in the miss entries
and the line in the write slots. S2 computes the count with one add or
subtract, writes the way and creates write-backs, miss entries and events.
The ways are read in every cycle, and S1 uses the read only for an operation
that needs it, so the late pick in S0 reaches only the read address. The
SECDED check of the way words lies at the start of S1, between the RAM
outputs and the tag compare. In ``make synth`` of the full build that path
from the macros to S2's registers had about 10 ps of slack at the slow
corner, where the worst paths of the cache start elsewhere. S0 is
``rhm_rcc_issue`` and S1 is ``rhm_rcc_lookup``. S2, the way RAMs and the
scrub stay in ``rhm_rcc_rank``, which also holds the miss entries
(``rhm_rcc_miss``), the write slots (``rhm_rcc_wbuf``) and the event FIFO with
the unresolved counts (``rhm_rcc_count``).

* Two operations on the same RCT line are never in S1 and S2 together. S0 holds
  back an operation whose line is in S1. Operations on other lines of the same
  set follow each other every cycle, and S1 takes the set from the write of S2
  and from the write of the cycle before, which its RAM read could not see.
* S1 counts the write-back that S2 creates in the same cycle, and a repair
  placed in the same cycle, as writes to their lines.
* S0 issues an operation only when the miss entries, write slots and event FIFO
  have room for it and for every operation ahead of it, so S1 and S2 never
  stall.
* S0 takes fills, decrements and the scrub in that order, and alternates
  between them and the GCT stream when both wait, so a GCT operation waits at
  most one cycle for them while resources allow. The scrub step in turn
  alternates with late reports, fills and decrements when they wait, so it
  gets at least every fourth cycle. An ``RCC_INIT`` takes one S0
  slot per line, and ``op_ready_o`` rises with the last one.
* S0 always offers the lowest miss entry that is ready to fill (or holds a
  late report) and was not taken in the cycle before. Picking that entry from
  the entry states was the longest path of the cache, so the miss entries
  register the two lowest ready entries of their next state, with their
  fields, and offer the second when S0 has just taken the first. For fills
  the entry that takes its byte from the response is registered beside the
  two lowest entries that stay ready, and the choice among the three is
  registered one-hot, so neither the response nor S0's take drives the wide
  field select. This is the same entry in the same cycle as before, which an
  assertion checks.
* Operations on one row are applied in the order S0 takes them. A GCT
  operation and a decrement of the same row offered together may be taken in
  either order.
* Writes to one line leave in the order they were created, one at a time: a
  write waits while another write to its line is outstanding or an older one
  is queued. Reads are not held by writes created after the miss, so a read
  and a write-back of another byte of the line can be outstanding together.
  The write slots register which of their writes may leave, from their next
  state, so the request arbiter starts from flops on that side.
  Reads and writes of the two ranks take turns for a two-entry request queue,
  whose ready comes from a flop so that ``meta_req_ready_i`` does not reach the
  miss entries and write slots. The takes sent back to the ranks come from a
  grant of their own, apart from the one that selects the request, because
  the miss entries and write slots act on them late in the cycle.

Count events
------------

Each rank sends its events in the order S2 made them. For one row, every event
reports the count after a longer prefix of the row's operations than the event
before, and when the cache is idle the last event reports them all. Events of
different rows may come in another order than their operations, because a hit
can pass a miss. A merged fill sends one event for all its operations. A
decrement sends an event even when the count does not change.

A decrement of the current epoch carries its job's id, and the event that
applies it sets that id's bit in ``ack``: the decrement's own event on a hit
or a miss served at once, or the fill's event when the decrement was merged
into a miss entry, which ORs the ids of every decrement merged into it. A
decrement of the previous epoch is dropped without an acknowledgement, and so
is one merged into a miss entry that is dropped at a boundary. The queue
needs none for them (mitigation document, Reduction against jobs in
flight). Each event
leaves ``cnt_valid_o`` at the earliest 3 cycles after its operation was
accepted.

``unres_o`` of a bank goes up by one for each accepted GCT operation (an
``RCC_INIT`` counts once) and down by the ACTs that each accepted event
reports, or when a dropped operation or miss entry takes its ACTs away. A
dropped miss entry or an accepted event is taken off one cycle later, which
keeps the late ready and accept signals off the count. It saturates at 63,
which an assertion forbids.

``STAT_RCC_HIT`` pulses for each increment or decrement of this epoch that
hits, ``STAT_RCC_MISS`` for each one that misses. The two ranks share each
bit, so a hit in both ranks in one cycle shows as one pulse.

Metadata port
-------------

A request carries op, line address, data, mask, ``poison`` 0 and
``BURST_NONE``. Reads have data and mask 0. The tag ``ctag`` holds the miss
entry (read) or write slot (write) in its low ``CTAG_IDX_W`` bits (4 in the full
size, 3 reduced, 2 formal), the rank above them and then a write bit; a tag is
used by at most one outstanding request. The response register takes a
response when it is empty, so ``meta_rsp_ready_o`` is low while a response is
used: one cycle for a write acknowledgement, and for a read one cycle per entry
waiting on it plus one. No bound on response latency is assumed, and a
response with a tag that has no request outstanding is dropped without an
error. The tag is matched against the requests outstanding in the first cycle
the response is offered, and the match is kept while it waits for ready, so a
stray response is never taken for the answer to a request issued in the
meantime.

The write slots act on an acknowledgement one cycle after it leaves the
response register, because the decode of the response and the slot update
behind it (the free-slot count, the first free slot and the age matrix) did
not fit in one cycle. The slot stays issued for that cycle, so a new write
or a miss of its line waits one cycle longer and the slot is counted as busy
by S0. A failed write is turned into a repair in the same cycle, with the
slots as they are then: a write-back of its line created while the
acknowledgement was registered is older than the repair, and the repair
leaves its byte alone. ``STAT_LOSS_LOCAL`` of a failed write pulses in that
cycle too.

Epoch boundary
--------------

At ``epoch_i.boundary`` the epoch bit changes, and from then on:

* cache entries of the old epoch bit count as empty and are replaced without
  write-back,
* miss entries of the old epoch are dropped one per cycle; an entry that
  owns an outstanding read waits for the response and then is dropped. An
  entry that holds merged increments first sends a late report through the
  pipeline: the event (row, t_h') with the previous epoch number, which
  carries its ACTs off ``unres_o``. S0 takes late reports before any other
  operation, and holds the GCT stream while one is left, so each report
  reaches the queue before any event of the new epoch for its row. An entry
  without increments leaves ``unres_o`` nothing to take,
* queued writes of the old epoch are dropped, so no stale write-back can land
  after an initialization of the new epoch; writes already sent complete, and
  a new write to their line waits for them,
* a scrub walks every set in free S0 cycles and invalidates entries of the old
  epoch bit, careful entries included, so that no entry survives to alias two
  epochs later.

The scrub needs ``RCC_SETS`` S0 cycles. It needs no room and waits for no
line, and it gets at least every fourth S0 cycle (see Operations), so a pass
ends within 4 x ``RCC_SETS`` cycles of the boundary as the cache sees it:
128 cycles in the reduced size and 2,048 in the full size. A boundary in
the sweep after reset adds the rest of the sweep, at most ``RCC_SETS``
cycles. The unit testbench checks the bound at every boundary, and in
``rcc_scrub_gap`` the longest pass under traffic took 78 cycles in the
reduced size (seed 1).

The next boundary must not come before the pass is done, which an assertion
checks. If it does, ``LOSS_RCC`` pulses and the scrub starts again.
``scrub_o`` is high while a pass runs, and in fail-safe mode ``rhm_epoch``
counts no REF while it is high, so there a boundary can overrun the pass only
in the cycles of an entry to the mode (tracker document, "Hold for the
cache's scrub").

Errors
------

A read response with status ``CRSP_UNCORR``, ``CRSP_POISONED``,
``CRSP_TIMEOUT`` or ``CRSP_REFUSED`` pulses ``ERR_RCT_LINE`` in the cycle after
it is taken, and every entry waiting on it takes t_h - 1 as its base. The owner
entry then stays behind its fill until a write slot is free and places a
repair: t_h - 1 in every byte of
the line except the bytes of write-backs of that line already in the write
slots. The slot takes its mask from those write-backs in the cycle after the
placement, which keeps the line compare off the slot registers. In that cycle
the repair is not sent and serves no miss, so a miss of its line then waits
for the repair and reads the line. The response is never held for that slot,
because write acknowledgements that free slots may be queued behind it. A failed read of an
old-epoch entry is only dropped. ``CRSP_CORRECTED`` is an ordinary response.

A write acknowledgement with a failing status also pulses ``ERR_RCT_LINE``. A
write of this epoch is then turned into a repair in its own slot, with max(t_h
- 1, its value) in every byte except the bytes of other write-backs of the
line, and sent again after every write to the line queued before the failure.
A repair that fails is turned into a repair again in the same way, as often as
it takes. Until it lands it serves the misses of its line like any repair, so
the rows of that line, and no others, are reported at t_h - 1 or above when
they are next touched. A failed write of an old epoch is freed. Note that a
line whose writes fail every time (a region error, say) keeps its slot until
the next boundary, and if every slot is held so, S0 takes no operation and the
GCT holds its ACTs until then.

Way words
~~~~~~~~~

The way RAMs correct a single-bit error in the word they return, so S1
compares the corrected word and the operation goes on as usual. S2
then writes the corrected word back to its way, unless the operation writes
that way anyway, so that the error is gone from the array too. This covers a
hit in another way, a victim that is not replaced, a scrub read and every way
that an operation only looks at. ``STAT_RAM_CORRECTED`` pulses once for the
operation in S2, however many of its ways were corrected. The next operation
on the set sees the written-back word through the forwarding, so one error is
counted once. No count is lost.

A word with two bits wrong is uncorrectable and pulses ``ERR_RCC_PARITY`` and
``STAT_LOSS_LOCAL`` in the cycle its operation is in S2. We cannot trust its
tag, so the row it held is unknown: it is one of the rows whose set is this
set in this rank (with 512 sets, 8,192 of the rank's 4,194,304 rows in the
full size). We bound the loss to those rows rather than enter the fail-safe.
S2 writes the way as an empty entry with the careful bit set and the epoch
bit of this epoch, and from then on the set is careful: a miss in it that no
miss entry holds is served from t_h - 1 at once (rule 2 of Hits and misses). A
row that is cached in another way, or in flight, keeps its own count, because
the lost row was cached in the bad way and so was in neither place. An
operation does not hit the bad way, and a fill or a served miss may take it.
Every entry that S2 writes into a careful set carries the careful bit, so the
mark survives replacements until the epoch bit changes. After a boundary the
careful entries count as stale, and the scrub clears them with the other old
entries.

This costs at most one extra mitigation for each row of the set that is
touched again in the epoch, where the fail-safe would run victim refreshes for
every bank. ``LOSS_RCC`` therefore pulses only for a scrub that was not done
before a boundary (Epoch boundary).

``STAT_LOSS_LOCAL`` also pulses for every failed write acknowledgement of this
epoch, a repair included, because its line then holds counts we no longer
know. A failed read does not pulse it. The two ranks share each bit, so losses
of both ranks in one cycle show as one pulse.

An injection (``ram_inject_i``) is held by every way RAM of both ranks until
its next write. ``bit_pos`` counts the stored word from the count's bit 0: the
count is bits 0 to 7, the tag 8 to 20, then careful (21), dirty (22), the
epoch bit (23), valid (24) and the check bits (25 to 30), in the full size.
The unit cases are ``rcc_ecc_single`` (single-bit errors at random positions:
counts exact, every correction counted once) and ``rcc_parity`` (double-bit
errors: careful sets).

Throughput
----------

S0 takes a GCT operation in every cycle unless its line is in S1, so on hits
the cache keeps up with the fastest ACT stream of a rank (one ACT every two
cycles). An operation adds to ``unres_o`` of its bank from the cycle after it
is accepted until the second cycle after its event is taken, 4 cycles for a
hit whose event is taken at once.

``rhm_mitq`` holds a bank once a second ACT arrives before the bank was idle,
and a bank is idle only when the GCT, this cache and the queue's own event
stages hold nothing of it. In the ``top_dr11`` test, where every hot row hits
and a bank may see an ACT every 8 cycles, that hold is the only one that
lowers act_allow, because an ACT keeps its bank busy for about 10 cycles
(about 4 in the GCT, 3 until its event leaves this cache and 2 in the queue's
event stages), and the test reaches 0.58 demand ACTs per cycle. Offering an
event from S2 when the FIFO is empty saves one of those cycles, and in a trial
raised the rate to 0.60, which is not enough, so the cache keeps its 3-cycle
event latency.

Model
-----

``model/rcc_pipeline.m`` is a Murphi model of one rank's pipeline, cycle by
cycle, at 4 rows in 2 lines of 2 rows, one group per line, one set of one way,
2 miss entries and 2 write slots, counts 0 to 3 with T_G 1 and t_h - 1 equal to
2. It holds the way array, the RCT, the miss entries, the write slots with their
age order, the request and response registers, the forwarding of the two
writes and the same-line hold, and an environment that sends GCT operations,
decrements, responses in any order and epoch boundaries. A ghost counter per
row counts ACTs since the last mitigation, and another the ACTs not yet
reported. Every count event must cover the true count less the unreported
ACTs, and every settled state must hold a count at least the true count for
every row with nothing unreported. It checks that a row is never both cached
and in flight, that at most one write per line is outstanding, and that every
state can drain.

Run it with ``rumur model/rcc_pipeline.m -o X.c && cc -O2 -mcx16 X.c -o X
-lpthread && ./X``. Its results are kept in the model file's header. A
first run with 4 ACTs stopped at 1,116,192 states on a fault: a read of a line
that fails gives t_h - 1 to a row whose stored count was above t_h - 1, and a
decrement merged into its entry then took the dispatched count off t_h - 1,
leaving the row below its true count until its next mitigation (case
``rcc_failed_read_merged_dec``). A fill now ignores the merged decrements of
an entry whose base came from a failed read, because t_h - 1 already stands
for the lost count. With that fix the model at 3 ACTs explores 526,429 states
with no error in about 200 s. At 4 ACTs it ran past 10 minutes without an
error, which is past the model budget. The smaller
run without decrements, errors and boundaries (129,885 states) passes with and
without the fix of rule 3, because two write slots cannot hold both
initializing writes and the write-back, so the review case is covered by the
smoke test rather than by the model.

What the model found, each now a test case:

.. list-table::
   :header-rows: 1

   * - Trace
     - Fix
     - Case
   * - the miss served from T_G a second time (rule without the fix)
     - rule 3 of Hits and misses
     - ``rcc_wb_behind_init``
   * - a failed read waited for a write slot while holding the response
       register, and the acknowledgements that free slots were behind it
     - the repair waits in the owner entry, the response is released
     - ``rcc_repair_holds_response``
   * - a failed read whose owner was dropped at a boundary while the response
       was held looked at a freed entry
     - the repair only when the owner still waits
     - ``rcc_owner_gone_at_boundary``
   * - write order kept by chaining each write to the youngest of its line lost
       an outstanding write when a queued one between them was dropped
     - age and same-line matrices
     - ``rcc_write_order_dropped``
   * - an initialization that skipped the bytes of an old-epoch write-back still
       outstanding left that stale count in the line
     - an initialization writes every byte of its group
     - ``rcc_init_over_old_writeback``

Decided while writing it: a miss may share a read only if the owner still waits
for its response when the sharer is allocated, else it reads on its own
(``rcc_share_after_response``). The model also showed that a repair can lower to t_h - 1 a count written back
after the failed read, and that a count at the top of its range loses
increments, which a decrement then turns into an
underestimate. At 8 bits this needs a row past 254, which the mitigation
queue's throttle does not allow, so the model marks such rows and does not
check them.

A row above t_h - 1 is due and its mitigation is pending, so the model marks
rows lowered this way and does not check them.

The model frees or requeues a write slot in the cycle its acknowledgement is
taken, one cycle earlier than the cache does (Metadata port), and it was not
run again for that change. In the extra cycle the slot still looks issued,
which only holds writes and misses of its line, and the next response
reaches the rank no earlier than the cycle after, so the cache acts as the
model does when the write's answer comes one cycle later.

The model predates the late reports of the previous epoch (Epoch boundary,
and Operations): it still drops an operation of the previous epoch, which
its checks allow because they follow one epoch. The unit testbench checks
the late reports instead (``rcc_epoch``, ``rcc_smoke``). The model has no job
ids either. The unit testbench gives each decrement a free id and checks that
an event acknowledges it only for its own bank, row and epoch, once, and
that no decrement of the current epoch is left unacknowledged at the end.

The model leaves out: more than one set or way and the victim choice, way word
errors, a second rank and the shared request register, ``RCC_INIT`` with t_h -
1 and repeated initializations, partial group masks, the count-event FIFO and
its back-pressure (events are taken at once), back-pressure on the request
port (it is always ready, since the response order and delay are free), and the
scrub of more than one boundary. Its environment is bounded to 4 ACTs, one
decrement, one failed response and one boundary per run.
