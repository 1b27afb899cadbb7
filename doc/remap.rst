Request remap
=============

``rhm_remap`` translates every host request in builds with the quarantine. A
request first reads two keyed Bloom filters, one per quarantine half. If
neither filter holds its row, the row is at home and the request leaves one
cycle after it was accepted. Otherwise the request looks up the pointer cache,
which gives the slot that holds the row or says that the row is at home, and
leaves three cycles after it was accepted. A request that misses in the cache
parks, and the unit walks the row's FPT entry through ``rhm_meta``. The rules
that keep one row's requests in order across moves, walks and filter clears
are those of the sections "Remap ordering" and "Clearing a filter" of the
quarantine specification (Quarantine and remap). This document describes how
the unit implements them.

The unit is split into ``rhm_remap`` (pipeline, output, pointer cache, hold
and clear control), ``rhm_remap_filter`` (keys, hashes, the four filter
parts and their clear) and ``rhm_remap_park`` (park entries, walks and their
responses).

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Full
     - Reduced
     - Formal
   * - Row id width ``W`` (bank and row)
     - 23
     - 16
     - 6
   * - Filter per half, two parts of 4,096 words of 8 bits
     - 8 KiB
     - 8 KiB
     - 8 KiB
   * - Pointer-cache entries (direct mapped)
     - 4,096
     - 4,096
     - 32
   * - Pointer-cache entry (valid, negative, tag, slot)
     - 30 bits
     - 15 bits
     - 4 bits
   * - Park entries, each with one walk and a queue of 4 requests
     - 8
     - 8
     - 8
   * - Repair queue entries
     - 8
     - 8
     - 8

The row id of a request is ``{rank, bg, ba, row}``, the packed
``row_addr_t``.

Pipeline
--------

A request accepted in cycle t goes through the following stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - input
     - The row is hashed with the keys of both halves, and the four filter
       parts and the pointer cache are read. The row is compared with the
       reserved region, both quarantine halves and the ``TABLE_ROWS`` table
       rows (interface specification, Request path).
   * - t+1
     - S1
     - The filter bits and the cache entry arrive. The row is compared with
       the held row and the rows of the park entries. A request to the
       reserved region, or a negative one that meets no held or parked row,
       leaves in this cycle. A positive request that hits and meets no held
       or parked row goes on to S2. Every other request parks.
   * - t+2
     - S2
     - The slot of the cache entry is turned into its location
       (``slot_location(slot, cfg_i.quar_base)``).
   * - t+3
     - S3
     - The translated request leaves from the output register.

The compare with the held and parked rows is made one cycle early. In every
cycle the unit compares the row that S1 will hold in the next cycle (the
accepted request's row, or the row already in S1) with the hold and install
registers of the next cycle and with the park entries' rows, including the
row that a push or a head push places in a free entry in this cycle. The
results are registered, and in S1 only the park entries' valid bits pick
which compare applies. So in S1, ``req_valid_o`` waits only for the filter
RAMs, and after them there are only the parity check, the one-hot select of
the bit and a few gates. The rows of S2, S3 and the park entries are compared
with the next cycle's held rows in the same way, so that the head push and
the releases also start from registers. Assertions check that every early
compare equals the compare of the registers it stands for.

A request is therefore compared with the held and parked rows exactly once, in
S1, whatever its filter result. Positive and negative requests meet that
compare in arrival order, so one row's requests cannot pass each other on the
way to it (rule 1 of the remap ordering). Only S1 parks new requests, one per
cycle, so a row parked by one request is seen by the next request's compare in
the following cycle (rule 3). The one exception is a request to a held row
that the hold finds in S2 or S3, which goes back to the head of its row's
queue (see "Hold of a moved row").

A request leaves on ``req_o`` from S1 (negative, or reserved with ``error``
set), from S3 (cache hit, or a parked request being released), or from the
skid register. When ``req_ready_i`` is low, the request that would have left
moves into the skid register, and the skid register leaves first once
``req_ready_i`` is high. While the skid register is full, no other request
leaves, and S1, S2 and S3 move on only into free stages. A negative request
and a hit never compete for ``req_o`` without backpressure, because
``req_ready_o`` is low in the cycle in which S2 holds a hit (see below).
When backpressure makes them compete, the older request (S3) leaves first.

``req_ready_o`` is a function of registers and ``open_i`` only. It is high
when all of the following hold:

* ``open_i`` is high and was high in the previous cycle, and the start-up
  clear has ended;
* no filter clear is waiting to start (see "Filter clear"), and no install
  is waiting to read its filter words (see "Install port");
* the skid register and S2 are empty, and S1 and S3 are not both full;
* no park entry has a request ready to be released;
* at least two park entries are free;
* S1 does not hold a request whose row's queue is full.

So a negative request costs no throughput, a hit closes ``req_ready_o`` for
one cycle (while it is in S2), and a released request for one cycle.
Because of these conditions, a request accepted while ``req_ready_i`` stays
high and no queue is full always finds S1 free and leaves at its target
latency. Under backpressure, or when its row's queue is full, S1 can hold its
request for some cycles, and it does so only while ``req_ready_o`` is low.
S1 keeps its two filter results in a register after its first cycle, because
an install may read the filter RAMs while S1 waits. The cache RAM is read
only by accepted requests, so its output stays valid.

Filters and hashes
------------------

Each half h has a filter of 65,536 bits in two parts of 32,768 bits. A row
sets one bit in each part, chosen by a hash of the row id with one key per
part, K(h,0) and K(h,1), each ``W`` bits. A request is positive when, in
either half, both of its bits are set. Each part holds 4,096 words of 8
bits. The upper 12 bits of a 15-bit hash index select the word and the lower
3 bits the bit in it. We use 8-bit words so that a clear writes 8 bits per
cycle and takes 4,096 cycles. The price is that setting a bit needs a read of
its word first (see "Install port"), which is rare.

A part is built as eight 1R1W RAMs (``rhm_ram_1r1w``) of 512 words, and word
a sits in RAM ``a mod 8`` at address ``a / 8``. A lookup reads all eight, and
each RAM's word is checked for parity and its bit selected before the RAM is
chosen by a one-hot register. This keeps the parity check ahead of the wide
select, because the request valid of a negative request is decided from
these reads in the cycle after acceptance. A clear writes zeros into all
eight RAMs at once, so every address is written eight times over its 4,096
cycles, with the same 12-bit address that clears the pointer cache.

The hash of row id r with key K is computed in one cycle without a multiplier:

#. ``u = r XOR K``;
#. ``v[i] = u[i] XOR (NOT u[i+1] AND u[i+2])``, indices taken modulo ``W``;
#. the index is ``v`` folded to 15 bits: ``v[i]`` for i below 15 goes to
   index bit i, and ``v[i]`` for i from 15 up to index bit
   ``(i - 8) mod 15``, XORed with what is there.

For example, in the full size, row 1000 (0x3E8) of bank 17 has row id
0x2203E8. With the key 0x37F565, ``u`` is 0x15F68D and the index is 0x42AC.

Step 2 is the nonlinear step of the Keccak permutation. Without it the hash
would be linear, and two rows would collide under every key or under none, so
rows chosen to collide would stay false positives across re-keying. With it,
which rows collide depends on the key. Bit i from 15 up is folded onto bit
i - 8 (bits 7 to 14 in the full size) rather than onto bit i - 15, so that no
single term of step 2 reaches two bits that fold together. Row ids that differ
in one bit therefore never collide. One step of chi still leaves some pairs
more likely to collide than random ones: two row ids that differ in bits i and
i+8 (i from 7 to 14 in the full size) share an index in a part for up to one
key in four, against one in 32,768 for a random pair. A false positive costs
only a walk, so we accept this for a hash of a few gate levels.

We use two hash functions. For n rows in a half, the rate of false positives
of a half is about ``(1 - exp(-n / 32768))^2``. At the sustainable 18,750
migrations per epoch this is 19 %, against 25 % with one function over the
whole 65,536 bits. With 5,000 rows it is 2 % against 7 %. With a full half of
40,960 rows two functions give 51 % against 47 %, which we accept because the
drain empties a half every other epoch. Three functions would need six filter
parts for a small further gain.

A half in which the warm start lost an RPT line (``rpt_lost_i``) can hold
rows that have no bit in its filter, because the start could not read which
rows sit in that line's slots. Its filter therefore reads positive for every
row until the next reset. Every request then takes the cache path, and a
miss walks FPT, which names the slot or leaves the request with ``error``
set when FPT is lost too. The flags are set during the start, before
``open_i`` rises, and are registered, so the filter result of a request
never changes while requests flow and ``req_valid_o`` still waits only for
the filter RAMs. Such a half is lost, so it is never drained or cleared.

A parity error on a filter read counts as a set bit, so the request looks up
the cache. A parity error on the read of an install makes the install write
the whole word with ones, which only adds false positives until the next
clear. The injection of class ``RAMI_BLOOM`` is given to all 32 filter RAMs.

Keys
----

A 32-bit Galois LFSR (polynomial x^32 + x^22 + x^2 + x + 1, reset value 1)
steps in every cycle. The four keys are taken from it and the register seed
``quar_cfg_i.key_seed`` (``s``). With k = 2h + p, key K(h,p) is the low ``W``
bits of ``rotl(lfsr, 8k) XOR rotr(s, 4k)``, where rotl and rotr turn a 32-bit
word left and right. So K(0,0) is the low bits of ``lfsr XOR s`` and K(1,1)
those of ``rotl(lfsr, 24) XOR rotr(s, 12)``.

After reset, the keys of both halves are loaded in every cycle until the
first install is accepted or ``open_i`` is high, and then kept. The keys of a
half are loaded again in the last cycle of that half's clear, so the rows
hashed after the clear use the new keys.

Pointer cache
-------------

The pointer cache is direct mapped, with 4,096 entries of one ``rhm_ram_1r1w``.
The index of row id r is ``r[11:0] XOR r[W-1:12]`` (the high part zero
extended), and the tag is ``r[W-1:12]``. The formal size uses a 5-bit index
in the same way. Row id 0x2203E8 of the example above has index
0x3E8 XOR 0x220 = 0x1C8 and tag 0x220. The bank bits are at the top of the
row id, so rows with the same row number in different banks fall in
different entries. An entry holds a valid bit, a negative bit (the row is at
home) and the slot.

A direct-mapped cache needs no search and no read before a write, so every
write is one cycle on the write port and never takes the read port from a
request. Three writers share the write port, in this priority:

#. the start-up clear, which writes every entry invalid, one per cycle, in
   the 4,096 cycles of the filter sweep;
#. a fill from a walk that answered (slot, or negative for an empty FPT
   entry);
#. an install from ``rhm_quar`` (``INSTALL_MOVE``: the slot,
   ``INSTALL_RETURN``: negative). An install waits in its register while a
   fill writes.

A walk's negative result is cached like a slot. It stays true until a move
of the row, whose install rewrites the entry, and the cache is cleared after
every reset, so a negative entry cached while a half reads positive for
every row cannot outlive that state.

A fill and an install of one row never race. An install of row X happens only
during a hold of X, and every walk of X that is in flight when the hold
starts is discarded and fills nothing. A walk of X is not issued while X is
held. The later of two writes to one entry wins. A parity error on a cache
read counts as a miss, and the fill of that walk rewrites the entry.

A read and a write of the same RAM address in one cycle return an undefined
word from the wrapper. The unit compares the addresses and takes the written
value instead (the new cache entry, or the written filter word).

Park entries and walks
----------------------

A park entry holds a row id, the state of its walk, the row's translation
once known, and a queue of up to four requests in arrival order. A row counts
as parked while its entry is valid. An entry is taken by a request that parks
in S1 when no entry holds its row, or by a request that a hold takes back,
and freed when its queue is empty and no walk of it is in flight (a
discarded one included).

An entry without a translation that is not held issues a walk. One walk
request is picked per cycle, lowest entry first, into a register that drives
``walk_req_o``:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``op``
     - ``META_RD``
   * - ``addr``
     - ``fpt_line(bank, row, mirror, cfg_i.table_base)``
   * - ``data``, ``mask``, ``poison``
     - zero
   * - ``burst``
     - ``BURST_NONE``
   * - ``ctag``
     - the index of the park entry

Each entry has at most one walk request outstanding, so up to eight walks are
in flight. Eight is the number of row-opening requests that ``rhm_meta`` lets
out at once (``META_CREDITS`` per rank, two ranks), so more entries would not
make walks faster, and fewer would leave the metadata port idle when misses
come in a burst to different rows.

``walk_rsp_ready_o`` is always high. The entry of a response is
``row mod 16`` of the line (bytes ``4 * (row mod 16)`` to ``+3``), read as an
``fpt_entry_t``. A response is good if its status is ``CRSP_OK`` or
``CRSP_CORRECTED`` and the entry is either empty (valid clear, the row is at
home) or names a slot below ``2 * SLOTS_PER_HALF``.

.. list-table:: Handling of a walk response
   :header-rows: 1

   * - Response
     - Action
   * - discarded walk
     - ignored. The entry issues a new walk if it still has no
       translation once the hold has ended.
   * - good, primary copy
     - translation taken, cache filled
   * - bad, primary copy
     - the mirror copy is read
   * - good, mirror copy
     - translation taken, cache filled, and the pair (bad primary line,
       good mirror line) is sent on ``repair_o``
   * - bad, mirror copy
     - the entry's requests leave with ``error`` set, untranslated.
       ``loss_o[LOSS_PTR]`` and ``err_o[ERR_PTR_FATAL]`` pulse once. The
       cache is not filled.

A request that joins the queue of a failed entry before it is empty also
leaves with ``error``. Once the entry is free, a later request to that row
misses in the cache again, parks, and walks both copies again. It leaves with
``error`` if both are still bad, and the loss and fatal error pulse again.

A move of the row ends the failure. The drain finds the row through RPT and
not through the lost FPT line, so a return can start while a failed entry
still holds requests (for example while the front end holds them back
behind the fail-safe chain that the loss started). The hold makes the entry
forget its result, as for any translation, and the install gives it the
row's new place, so those requests leave there without ``error``. A request
already offered on ``req_o`` keeps its ``error`` and its home row, and the
move waits for the front end to take it. The fail-safe chain can hold the
front end's queue full for that long, but no longer than fail-safe mode.

Repairs wait in a queue of eight entries, which drives ``repair_*``.
``rhm_quar`` takes one only between moves, so several can be waiting. To
keep ``walk_rsp_ready_o`` high (a low one would hold back the responses of
``rhm_quar``'s copy) and still keep every repair, a walk request is picked
only while the number of queued repairs plus the number of walks in flight
(the new one included) is at most eight. Every walk in flight can then add
its repair. With many repairs waiting, walks pause until ``rhm_quar`` takes
some.

Release
-------

An entry releases its requests when it has a translation, no walk in flight
and its row is not held. The head of its queue is loaded into S3 with its
bank and row replaced by the translation and ``error`` set if the walk
failed. One request is released per cycle while S2 and the skid register
are empty, lowest entry first, and ``req_ready_o`` is low while any entry can
release.

Hold of a moved row
-------------------

``hold_valid_i`` and ``hold_row_i`` are registered. The hold is applied from
the cycle after ``hold_valid_i`` rises. It is still applied in the cycle
after the last one in which ``hold_valid_i`` is high, and in the cycle after
the install's filter and cache writes, whichever is later. So X stays in the
S1 compare in the cycle after those writes, as rule 5 of the remap ordering
asks, also when the install had to wait for a fill. For example, with the
install handshake of a move in cycle i and ``hold_valid_i`` low from i+1,
the filter words are read in i+1, written with the cache entry in i+3 (or
later, behind a fill), and the hold is applied up to i+4.

While the hold is applied:

* a request to X in S1 parks (taking a new entry, without a walk, if X had
  none);
* a request to X in S2, or in S3 while the skid register is full, is not
  offered on ``req_o``, so it is taken back and pushed at the head of X's
  queue, one per cycle and S2 first. It passed S1 before every request still
  queued for X, or it was the head of that queue, so the head is its place.
  S1 waits in that cycle. The push is not made into a full queue or into the
  last free entry, and the request then stays where it is;
* the entry of X, if any, releases nothing, issues no walk, and forgets its
  translation in the first cycle of the hold. A walk of X in flight at that
  cycle, or in the walk request register, is marked discarded (rule 7);
* ``hold_empty_o`` is high, one cycle later, when S2, S3 and the skid
  register hold no request to X. After the pushes above, only a request
  offered on ``req_o`` (in the skid register, or in S3 with the skid
  register empty) can keep it low. It is low in the cycle after one in which
  ``hold_valid_i`` is low, so it is first high two cycles after the hold
  rises if no request to X is in flight.

The install writes the translation into X's entry (the location of the slot,
or X itself for a return), so the parked requests leave for the new location
once the hold has ended and any discarded walk has returned. An entry whose
hold ended without an install walks FPT.

Two limits of the hold should be known. First, X's queue holds at most four
requests. Requests to other rows keep passing while it fills, but a fifth
request to X waits in S1 until the release frees a place, and the requests
behind it wait too, because the port takes requests in order. A row that is
hammered during its own move can therefore stop host traffic from its fifth
held request until the release, which is the length of the copy and the
pointer writes. Second, ``hold_empty_o`` waits for a request to X that is
already offered on ``req_o``, because a valid request cannot be taken
back. The front end may refuse ``req_o`` for a while, for example while its
queue is full of demand that ``act_allow_o`` holds. This cannot last through
a move, because ``rhm_quar`` sends the job's victim refresh before the hold,
so the held demand goes on and the front end takes the request (quarantine
specification, Steps of a move).

Filter clear
------------

When ``clear_valid_i`` is seen, ``req_ready_o`` falls in the next cycle. The
clear starts, with ``clear_ready_o`` high for one cycle, when S1, S2, S3, the
skid register and the install register are empty. This is stricter than the
rule of the quarantine specification and costs a few cycles. ``req_ready_o`` is
high again in the next cycle. From that cycle the filter of half
``clear_half_i`` reads negative, and its two parts are written with zeros,
one word of each per cycle, for 4,096 cycles. In the last of these cycles
its keys are reloaded. ``clear_done_o`` pulses in the next cycle, from which
the filter is read normally with the new keys.

A clear does not wait for parked requests: they keep their place by rule 2.
An install for the half being cleared waits until the clear has ended.

Start-up
--------

After reset the filter RAMs and the pointer cache hold unknown data. The
unit writes zeros into every filter word and every cache entry, which takes
4,096 cycles. Until then ``req_ready_o``, ``install_ready_o`` and
``clear_ready_o`` are low. A cold or warm start of ``rhm_quar`` takes longer,
so the wait is normally not seen at the top.

Requests inside the unit at a reset (in a stage, the skid register or a
park entry) are lost, as the interface specification states.

Install port
------------

``install_ready_o`` is high when the install register is empty and the
start-up clear has ended. An install that sets filter bits first reads the two
words of its row in the filter of the slot's half. It does so in the first
cycle in which the half is not being cleared, and ``req_ready_o`` is low from
the cycle after the install is taken until that read, so that no request uses
the read port. The read does not wait for S1 to empty, because a request in S1
can wait for the front end, and the front end can wait through ``act_allow_o``
for the move that sent the install. The words arrive in the next cycle and are
kept in a register. From the cycle after that, the install writes the words
with the row's bits set, and the cache entry, in the first cycle in which no
fill writes the cache. An ``INSTALL_RETURN`` needs no read and is done in the
first cycle without a fill. A filter clear does not start while the install
register is full, so the words cannot change between the read and the write.
With no fill and no clear, an install is done three cycles after it is taken,
and the hold is applied up to the cycle after that.

.. list-table::
   :header-rows: 1

   * - Kind
     - Filter
     - Cache
     - Park entry of the row
   * - ``INSTALL_MOVE``
     - bits of the row set in the filter of the slot's half
     - slot
     - translation: the slot's location
   * - ``INSTALL_RETURN``
     - none
     - negative
     - translation: the row itself
   * - ``INSTALL_FILTER``
     - bits of the row set in the filter of the slot's half
     - none
     - none

Errors and statistics
---------------------

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses when
   * - ``stat_o[STAT_BLOOM_NEG]``
     - a request outside the reserved region leaves S1 with a negative
       filter result (also if it then parks)
   * - ``stat_o[STAT_BLOOM_POS]``
     - a request leaves S1 with a positive filter result
   * - ``stat_o[STAT_PCACHE_HIT]``, ``stat_o[STAT_PCACHE_MISS]``
     - a positive request leaves S1 with a cache hit or miss
   * - ``stat_o[STAT_WALK]``
     - a walk request is accepted by ``rhm_meta`` (primary or mirror)
   * - ``loss_o[LOSS_PTR]``, ``err_o[ERR_PTR_FATAL]``
     - a walk finds both copies bad

Every pulse is registered and lasts one cycle. Other bits are zero.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Leaves in cycle (accepted in t, ``req_ready_i`` high)
   * - Reserved region
     - t+1, with ``error``
   * - Bloom negative
     - t+1
   * - Cache hit
     - t+3
   * - Cache miss
     - r+3 at the earliest, where r is the cycle in which the walk response
       with the translation arrives. The row's further parked requests
       follow one per cycle.
   * - Held row
     - after the hold ends, in arrival order

While a half has an RPT line lost in the warm start, every request reads
positive, so it leaves after three cycles on a hit and after a walk on a
miss. The targets above hold for normal operation.

A row that is in no filter can still read positive. It then takes the cache
path: three cycles if the cache holds its negative entry, a walk otherwise.
The keys are internal, so a testbench cannot tell in advance which rows do
this. With n rows set in a half, a random row reads positive in that half
with a probability of about ``(n / 32768)^2`` (below 10^-6 for 30 rows), and
a test that checks the one-cycle target should use rows that are not close
to the quarantined ones in the sense of the hash section.

Ports
-----

The port list is fixed by the quarantine specification's interface between
``rhm_quar`` and ``rhm_remap``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, asynchronous active-low reset
   * - ``cfg_i``
     - in
     - ``quar_base`` and ``table_base``, static while requests flow. They are
       registered inside, so a change takes effect two cycles later.
   * - ``quar_cfg_i``
     - in
     - ``key_seed``
   * - ``ram_inject_i``
     - in
     - ``RAMI_BLOOM`` to the filter RAMs, ``RAMI_PCACHE`` to the cache
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - host requests
   * - ``req_valid_o``, ``req_ready_i``, ``req_o``
     - out, in, out
     - translated requests
   * - ``walk_req_*``, ``walk_rsp_*``
     - out, in
     - FPT reads, client ``CLIENT_WALK`` of ``rhm_meta``
   * - ``open_i``
     - in
     - level, requests may be accepted
   * - ``hold_valid_i``, ``hold_row_i``, ``hold_empty_o``
     - in, in, out
     - hold of a row being moved
   * - ``install_valid_i``, ``install_ready_o``, ``install_i``
     - in, out, in
     - filter and cache writes of a move
   * - ``clear_valid_i``, ``clear_ready_o``, ``clear_half_i``,
       ``clear_done_o``
     - in, out, in, out
     - clear and re-key of a filter
   * - ``repair_valid_o``, ``repair_ready_i``, ``repair_o``
     - out, in, out
     - a pointer line read bad whose mirror read good
   * - ``rpt_lost_i``
     - in
     - per half, an RPT line of the half was lost in the warm start
   * - ``loss_o``, ``err_o``, ``stat_o``
     - out
     - event pulses
