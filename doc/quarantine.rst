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
occupant left, the half's filter is cleared and re-keyed, and the half is
ready for its next epoch.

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

The victims of P are refreshed when the job is taken, before its lookup and
its move (see Jobs), and not after the move, because the move waits on the
request path and on table rows. A request to X that has reached ``req_o``
stays there until the front end takes it, and the front end may hold it back
while its queue is full of demand for X's bank. That demand waits for
act_allow, which rhm_mitq keeps low while the job is in flight. Once the
job's refresh ACTs are seen, the job retires, the bank's demand goes on and
the front end takes the request, so the hold ends. The wait has no time
limit. For example, a row hammered back to back is due with 64 requests to
its bank queued in the front end and one more to the row on ``req_o``: its
move holds the row, its refresh runs, the queue drains and the copy starts a
few hundred cycles later. The lookup read and the pointer writes of steps
4, 5 and 8 go to table rows, some of them in the job's own bank. rhm_meta
holds an access to a table row that is due, and rhm_mitq dispatches a due
table row of a bank only after that bank's job has retired, so these
accesses would wait for the job's refresh too.

We do not refresh P's victims a second time after the move. The mitigation
specification bounds the ACTs of a location between two restorations of its
victims by ``T_H + slack - 1``, whatever their source, and the early refresh
keeps that bound. A copy read of P issued before the refresh has taken effect
is covered by the migration term of the slack (``MIGRATION_ACTS``). Every
later ACT of P, the copy read and the demand for X still queued in the front
end included, is added by the tracker to P's count less the job's decrement,
and that remainder already holds every ACT of P since the dispatch. So P
becomes due again, and its victims are restored again, before it can pass
the bound. After the release the requests of X go to S, and P sees only
refreshes and later moves, which are counted like any other ACT.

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

Table layout
~~~~~~~~~~~~

Slot s, from 0 to ``2 * SLOTS_PER_HALF - 1``, lies in bank ``s mod
NUM_BANKS`` at row ``quar_base + s / NUM_BANKS`` (``slot_location``). Half 0
holds slots ``[0, SLOTS_PER_HALF)`` and half 1 the rest. In the full
configuration a half is 640 rows in each of the 64 banks, 40,960 slots, and
in the reduced one 32 rows in each of 8 banks, 256 slots.

The tables lie in the table region of every bank in this order, with the
rest of its ``TABLE_ROWS`` rows unused:

.. list-table::
   :header-rows: 1

   * - Table
     - Rows from ``table_base``, full
     - Rows from ``table_base``, reduced
   * - RCT
     - 0 to 15
     - 0
   * - FPT
     - 16 to 79
     - 1 to 4
   * - FPT mirror
     - 80 to 143
     - 5 to 8
   * - RPT
     - 144
     - 9
   * - RPT mirror
     - 145
     - 10

FPT[X] of row r is in row ``r / 2048`` of its table, column ``(r / 16) mod
128``, and RPT[s] is in column ``s / (16 x NUM_BANKS)`` of the RPT row.

.. list-table::
   :header-rows: 1

   * - Table
     - Primary copy
     - Mirror
     - Entry in the line
   * - FPT[X], X = (bank b, row r)
     - bank b, line ``fpt_line(b, r, 0, table_base)``
     - bank ``partner_bank(b)``, line ``fpt_line(b, r, 1, table_base)``
     - ``r mod 16``
   * - RPT[s]
     - bank ``s mod NUM_BANKS``, line ``rpt_line(s, 0, table_base)``
     - its partner bank, line ``rpt_line(s, 1, table_base)``
     - ``(s / NUM_BANKS) mod 16``

``partner_bank`` flips the top bit of the bank index, so the two copies of a
line are in different ranks. Entry k of a line is bytes ``4k`` to ``4k + 3``,
little-endian, and is written with byte mask ``0xF << 4k``. The entries are
the packed structs of ``rhm_pkg``:

.. list-table::
   :header-rows: 1

   * - Entry
     - Bit 31
     - Middle bits
     - Low bits
   * - ``fpt_entry_t``
     - valid
     - zero
     - slot (``SLOT_W`` bits)
   * - ``rpt_entry_t``
     - valid
     - zero
     - home row, ``{rank, bg, ba, row}``

An empty entry is all zero. For example, row 0x1234 of bank 5 in the full
configuration has its FPT entry in entry 4 of column 0x23 of row
``table_base + 18`` of bank 5 (FPT starts at row ``table_base + 16``, and
each FPT row holds 2,048 entries), and its mirror in the same place of row
``table_base + 82`` of bank 37.

An entry is malformed when it is not valid but has a bit set, when its
middle bits are not zero, when an FPT entry names a slot at or above ``2 *
SLOTS_PER_HALF``, or when an RPT entry names a home row at or above
``quar_base`` (inside the reserved region). A line with a malformed entry
counts as uncorrectable, like a line read with status ``CRSP_UNCORR``.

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

Migration engine
----------------

rhm_quar takes mitigation jobs from rhm_mitq, decides for each whether to
move its row or to refresh the victims, and runs the moves, the drain, the
start and the table repairs. It is the only writer of FPT and RPT and runs
one of these at a time, so its own reads of the tables always see its own
last writes. A sequencer picks the next piece of work when it is idle, in
this order: a waiting job, a repair reported by rhm_remap, a filter clear,
one return of the drain. The copy and pointer accesses go through client
``CLIENT_COPY`` of rhm_meta, and the start uses ``CLIENT_INIT``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cfg_i``, ``quar_cfg_i``
     - in
     - ``enable``, ``fgr``, ``refs_per_epoch``, ``quar_base`` and
       ``table_base``; ``quar_cfg_i.enable`` admits migrations and
       ``quar_cfg_i.warm`` chooses the start
   * - ``epoch_i``
     - in
     - epoch number (bit 0 names the current half), boundary pulse and
       fail-safe level
   * - ``obs_valid_i``, ``obs_i``
     - in
     - observed stream, for the REF count of the epoch
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in, out, in
     - jobs from rhm_mitq (``quar_job``); ``job_ready_o`` is high while the
       job register is empty
   * - ``job_take_o``
     - out
     - registered, see below
   * - ``mitq_vref_*``, ``vref_*``
     - in, out
     - rhm_mitq's victim-refresh jobs pass through to rhm_vref, merged with
       the engine's own
   * - ``copy_req_*``, ``copy_rsp_*``
     - out, in
     - client ``CLIENT_COPY``
   * - ``init_req_*``, ``init_rsp_*``
     - out, in
     - client ``CLIENT_INIT``
   * - ``open_o``, ``hold_*``, ``install_*``, ``clear_*``, ``repair_*``
     - out, in
     - control of rhm_remap
   * - ``rpt_lost_o``
     - out
     - per half, a register that is set when the warm start finds an RPT
       line of the half bad in both copies, read by rhm_remap
   * - ``loss_o``, ``err_o``, ``stat_o``
     - out
     - one-cycle pulses, listed under Reports

Jobs
~~~~

``job_take_o`` is a register that is 1 when all of the following held in
the previous cycle: the start has ended, fail-safe mode is off,
``quar_cfg_i.enable`` is 1, the job register is empty and no job arrived,
the sequencer is idle and starts no other work, and the current half either
takes migrations, has room and passes the admission test below, or is full.
Jobs keep coming while the half is full so that the lookup refuses those that
need a move and ``STAT_QUAR_REFUSED`` counts them. rhm_mitq
then routes a due job here instead of to rhm_vref, and the job arrives in
the one-entry job register one cycle after the take. rhm_mitq never
dispatches in two cycles in a row, so at most one job comes per take.

Because of that cycle, the sequencer starts a repair, a clear or a drain
step only in a cycle in which ``job_take_o`` is 0 and no job arrives. When
such work is waiting, ``job_take_o`` is 1 for one cycle and then 0 for one
cycle before the work starts (it is not raised at all while no move is
allowed), so jobs still get in between the returns of a drain. A job is
therefore never in the register while the engine runs other work. This
matters because a job in flight keeps act_allow of its bank low, and a clear
or a return can wait for the front end to take a request, which may need
that bank's demand to go on first.

The job's bank and row name the location P that is due. A row in
``[quar_base, quar_base + 2 * QUAR_ROWS_PER_HALF)`` is slot ``s = (row -
quar_base) * NUM_BANKS + bank``, and any other row is a home row. The engine
reads RPT[s] or FPT[P] (with the mirror fallback below) and decides:

.. list-table::
   :header-rows: 1

   * - P
     - Entry
     - Action
   * - home row
     - FPT[P] empty
     - migration of P to the next slot of the current half
   * - home row
     - FPT[P] valid
     - victim refresh (the data is in quarantine)
   * - slot s
     - RPT[s] names X
     - onward move of X from s to the next slot of the current half
   * - slot s
     - RPT[s] empty
     - victim refresh (the slot is empty)
   * - either
     - both copies of the line bad
     - victim refresh, and the loss is reported

A migration or onward move also needs, when it is chosen, that fail-safe
mode is off, ``quar_cfg_i.enable`` is 1, the current half is free or in use
and not full, and the admission test passes. Otherwise the job goes to
victim refresh and ``STAT_QUAR_REFUSED`` pulses. A job that goes to victim
refresh leaves on ``vref_o`` unchanged except for kind ``MIT_VREF``.

Every job leaves on ``vref_o`` in that form as soon as the engine takes it
from the register, before its lookup, whatever the lookup then decides. The
victims of a due location are the right refresh for either outcome. The
lookup and the move go on without waiting for the output register, but a
job ends (in the sequencer) only after it has left. So every job that is
taken leaves on ``vref_o`` exactly once, and rhm_vref's retirement of its id
retires it in rhm_mitq, usually while the move is still copying.

The victim-refresh output is a register. The engine's own jobs go first and
rhm_mitq's pass-through jobs take the other cycles. The engine sends at most
one job per move, so the pass-through is never held for long.

Admission
~~~~~~~~~

A move copies 16 KiB (8 KiB read and 8 KiB written) over the 19.2 GB/s of
the subchannel, so it takes at least 853 ns. One tREFI of 3.9 us holds at
most 4.57 moves, and we budget 4.5 moves per REF, which is ``(n << 2) + (n
>> 1)`` for n REFs. With ``cfg.fgr`` set, tREFI is 1.95 us and the budget is
2.25 moves per REF, ``(n << 1) + (n >> 2)``.

The engine counts the REFs of the epoch per rank from the observed stream:
a REFab counts ``BANKS_PER_GROUP`` units and a REFsb one unit, and each
counter restarts at the boundary. The REFs done in the epoch are the larger
rank count shifted down by ``log2(BANKS_PER_GROUP)``, and the REFs left are
``refs_per_epoch`` minus that, or 0. A migration or onward move is admitted
when

``migrations of this epoch + returns owed + 1 <= budget(REFs left)``

where the migrations of this epoch are the slots taken from the current half
since it became free, and the returns owed are the occupied slots of the
other half while it is being drained. The test is pipelined over six
registers (count, maximum, subtraction, budget, sum, compare), so it lags
the REF count by a few cycles. That is harmless, because a move takes far
longer. No slot is taken in the boundary cycle itself, so that the test
has caught up with the new current half.

With no return owed the test admits 36,864 migrations in an epoch of 8,192
REFs. If every epoch migrates at the same rate, its returns take the same
copy time in the next epoch, so the rate that is kept up is half of that,
18,432 per epoch, against the 18,750 of the exact figure.

Slots and halves
~~~~~~~~~~~~~~~~

In epoch e the current half is ``e mod 2`` (bit 0 of ``epoch_i.epoch``).
Slots are taken in order from the start of the half, one counter per half,
and a half that has taken ``SLOTS_PER_HALF`` slots refuses further moves.

.. list-table:: Half states
   :header-rows: 1

   * - State
     - Meaning
     - Next
   * - wait
     - empty, but may have been used in the current refresh window
     - free at the next boundary
   * - free
     - empty and cleared, its slot counter at 0
     - in use at its first move
   * - in use
     - has taken a move in this epoch
     - drain at the next boundary
   * - drain
     - its rows are returned home
     - clear when its scan finds no row left
   * - clear
     - its filter is cleared through rhm_remap
     - free at ``clear_done_i``
   * - lost
     - a pointer line of the half is bad in both copies
     - only a cold start leaves it

Only the current half takes moves, and only while it is free or in use. A
half that is still draining or clearing at the boundary that begins its
epoch takes no move in that whole epoch, even when its clear ends early, and
the jobs that would have moved a row into it go to victim refresh. A half
cleared during epoch e+1 takes moves again in epoch e+2, a full refresh
window after its slots were last filled, so no slot is used twice in one
window.

Copy
~~~~

The copy buffer is 128 lines of 512 bits in a ``rhm_ram_1r1w``. The read of P
is one row burst of 128 line reads, the first ``BURST_FIRST``, the last
``BURST_LAST``, in column order, and the write of S is a second burst of 128
line writes in the same order, each with a full byte mask. The read reports
done once its last line is sent, so the engine starts the write while read
data is still arriving. The two bursts form one run of 256 transfers, and
transfer n uses ctag n mod 64 and is sent only when transfer n - 64 has been
answered. At most 64 transfers are outstanding, every ctag names one of them,
and a line is always in the buffer before its write is sent, because its read
was answered before the transfer between them was sent. A response writes its
line into the buffer in the cycle after it arrives, and a two-entry queue
reads the buffer ahead of the write requests.

rhm_meta grants one line every two cycles to a client, which matches the
64 bytes per two cycles of the subchannel, so the copy takes 512 cycles plus
one metadata latency. A move also costs its ACTs (one for P, one for S),
which the tracker counts like any other. In ``top_q_dr12`` (reduced
configuration, metadata latency 8 to 60 cycles, seed 1) a migration took
764 cycles on average from its dispatch to its second FPT acknowledgement,
of which 258 cycles passed between the first copy read and the first copy
write, and back-to-back moves started every 976 cycles.

A read line answered ``CRSP_UNCORR`` or ``CRSP_POISONED`` is written to S with
``poison`` set, so the host sees the same error at the new location. A
parity error on the buffer read likewise sends the line with ``poison`` set,
and it is not read again. A read answered ``CRSP_TIMEOUT`` or
``CRSP_REFUSED``, or a write acknowledged with any status other than
``CRSP_OK`` or ``CRSP_CORRECTED``, abandons the move after all its lines
have been answered. Such a read line is still written to S, with ``poison``
set, because the write may already be under way. The pointer writes are
skipped, the install names the row's present location (``INSTALL_RETURN``
for a home row, ``INSTALL_MOVE``
with P for a slot), and the hold is released. The slot taken for it stays
unused, and the job has already left for victim refresh. A return
is tried again at once, because the drain reads the same RPT line again after
every return.

Pointer accesses
~~~~~~~~~~~~~~~~

A pointer read reads the primary line. If it is bad (``CRSP_UNCORR``,
``CRSP_POISONED``, ``CRSP_TIMEOUT``, ``CRSP_REFUSED`` or a malformed entry),
the mirror line is read. A good mirror is used, and the primary is rewritten
with the whole mirror line (full byte mask) before the read completes, and
``STAT_PTR_REPAIR`` pulses. The same holds with the roles exchanged. A line
bad in both copies is lost: ``LOSS_PTR`` and ``ERR_PTR_FATAL`` pulse, and
neither copy is written.

A pointer write sends both copies at once with the entry's byte mask and
waits for both acknowledgements. A copy acknowledged with ``CRSP_TIMEOUT`` is
sent again; rhm_meta holds the new write until the old one has landed or is
known to be lost. Any other status counts as written.

The pointer unit (rhm_quar_ptr) takes a command in a cycle it is idle. Its
two request registers load the op, line address and byte mask of the
command in every idle cycle, when nothing reads them, and only their pending
bits and the write data wait for the command to be accepted. The accept
depends on the state of the engine or of the start, and it drove every bit of
both request registers, which missed 600 MHz (``make synth``).

A repair from rhm_remap names a bad line and its good copy. It waits in a
one-entry register until the sequencer is idle, and the engine then reads the
good line again and writes it over the bad one. If the good line now reads
bad, the bad line is read instead and, when good, written back over the other
copy. If both read bad, the loss is reported.

Drain
~~~~~

A half in the drain state is scanned line by line: its RPT lines are columns
``[h * QUAR_ROWS_PER_HALF / 16, (h + 1) * QUAR_ROWS_PER_HALF / 16)`` of the
RPT row, in every bank. The engine reads a line, and if an entry names a
row X, it returns X from that slot to its home and then reads the same line
again, so an onward move that emptied a slot of the line in the meantime is
seen. A line with no row left moves the scan on. When the scan has passed
every line, the half goes to the clear state if no slot is occupied, and the
scan starts again otherwise (after an abandoned return). A line lost in both
copies puts the half in the lost state. A drain step starts only when the
sequencer is idle, and a job waiting in the job register goes first.

A return is a move with S = X's home and no step 4: the copy, FPT[X] cleared
in both copies, ``INSTALL_RETURN``, the release and RPT[s] cleared in both
copies. It has no job and so no victim refresh, because the slot is an
ordinary row for the tracker. ``STAT_RETURN`` pulses when it ends.

Reports
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Pulses when
   * - ``STAT_MIGRATE``
     - a migration or onward move ends, after step 8 and after its job has
       left
   * - ``STAT_RETURN``
     - a return clears its old RPT entry
   * - ``STAT_PTR_REPAIR``
     - a bad pointer line is rewritten from its good copy
   * - ``STAT_QUAR_REFUSED``
     - a job that needed a move goes to victim refresh because of a full half,
       or because fail-safe mode, a disabled or unavailable half or the
       admission test stopped it between the take and the lookup (otherwise
       ``job_take_o`` is low and the job goes to rhm_vref directly)
   * - ``LOSS_PTR``, ``ERR_PTR_FATAL``
     - a pointer line is bad in both copies, the warm start finds a table
       fault, or the cold start gives up a line

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - pointer line bad in one copy (engine read)
     - the other copy is used and the bad one rewritten with it
   * - pointer line bad in one copy (rhm_remap walk)
     - rhm_remap uses the good copy and reports the pair on ``repair_*``,
       and the engine rewrites the bad line between moves
   * - pointer line bad in both copies
     - ``LOSS_PTR`` and ``ERR_PTR_FATAL`` pulse, which puts the block in
       fail-safe mode. Requests whose translation needs the line leave with
       ``error`` set (rhm_remap). A job that needed it goes to victim
       refresh. A drain or start that meets it puts the half in the lost
       state, which keeps the slots and their filter bits until a cold start.
       A half whose RPT line the warm start lost also reads positive for
       every row in rhm_remap
   * - pointer write acknowledged with ``CRSP_TIMEOUT``
     - sent again
   * - copy read line uncorrectable or poisoned
     - written to S with ``poison`` set
   * - copy buffer parity error
     - the line is written to S with ``poison`` set
   * - copy line timed out or refused, or copy write not acknowledged OK
     - the move is abandoned before its pointer writes, as under Copy
   * - table fault in a warm start
     - ``LOSS_PTR`` and ``ERR_PTR_FATAL``, the rows are left as the tables
       name them and keep their filter bits, and the halves concerned are
       lost
   * - cold-start write timed out on all ``COLD_TRIES`` tries
     - ``LOSS_PTR`` and ``ERR_PTR_FATAL``, and both halves are lost

Cold and warm start
-------------------

After reset ``open_o`` is low, so rhm_remap accepts no request. The start
runs once, when ``cfg_i.enable`` first rises after reset, and
``quar_cfg_i.warm`` chooses which. Both use client ``CLIENT_INIT``. When the
start has ended, ``open_o`` rises and stays high until the next reset. A
half that is empty after a start is in the wait state and becomes free at
the next boundary, because the start cannot tell whether it was used in the
current refresh window. Fail-safe mode lasts past that boundary anyway after
a reset, so no migration is lost by it.

A cold start writes both copies of both tables empty before requests are
accepted. It writes every line of the FPT rows, both copies, in every bank,
as row bursts of zero lines with full byte masks, up to 64 outstanding, and
only when all of them are acknowledged does it write the RPT rows the same
way. FPT goes first so that a reset during the cold start never leaves an
FPT entry that no RPT entry names, in case the next start is warm. Both
halves end empty. In the full configuration the cold start writes 1,064,960
lines (about 3.5 ms at one line per two cycles), and in the reduced one
10,240.

The writer (rhm_quar_cold) keeps two rows in flight, so the responses of
one row come back while the next row is sent. The valid and the line
address of its request leave from flops, because rhm_meta loads its head
register straight from the client's request. The address is formed when the
request register loads, and the valid from the next state of the outstanding
lines, so the request is offered in the same cycles as before. A line acknowledged with
``CRSP_TIMEOUT`` is marked in its row, and when every line of the row has
been answered, the marked lines are written again in one more burst of that
row (``BURST_NONE`` if only one is left). Only the lines that timed out are
repeated, so a loss costs one line and not a phase. A line is written at
most ``COLD_TRIES`` (4) times. A line that times out on every try is given
up: ``LOSS_PTR`` and ``ERR_PTR_FATAL`` pulse and both halves end in the lost
state, because a table line that may hold old entries must never be trusted.

This bounds the start. It sends at most 4 x 1,064,960 writes in the full
configuration and 4 x 10,240 in the reduced one, and it ends when rhm_meta
has answered the last of them, each within its time-out once granted. A
repeated line can wait in rhm_meta while its timed-out write is still a
zombie (see "Time-outs and late writes" under rhm_meta). For example, with
0.3% of the writes timing out, a reduced cold start sends about 10,271
writes.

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

The engine runs this as two scans of every RPT line, both halves, each line
read in both copies. A copy that reads bad is rewritten from the other one
first, and a line bad in both copies puts its half in the lost state and
reports the loss. The start cannot tell which rows sit in the slots of such
a line, so it cannot send their filter bits. It sets the half's bit of
``rpt_lost_o`` instead, whether the line was lost in the first scan or only
in the second, and rhm_remap then reads that half's filter as positive for
every row until the next reset. The requests of such a row walk FPT and
reach its slot, or leave with ``error`` set when its FPT line is lost too.

1. First scan. For every distinct row X that the two copies of an entry
   name, FPT[X] is read (primary, with the mirror fallback), and if it names
   slot t, both copies of RPT[t]'s line are read to check that one names X.
   Both copies of FPT[X] are then written with the value read. A row whose
   FPT line is lost, or a failed check (a table fault), reports
   ``LOSS_PTR`` and ``ERR_PTR_FATAL``, the rows concerned are left as they
   are and the halves of the slots involved are put in the lost state. The
   scan then goes on to the other row of the entry. A row whose check failed
   also sends ``INSTALL_FILTER`` for X and t, so that its requests walk FPT
   and reach t, where its FPT entry places it.
2. Second scan, after every write of the first is acknowledged. For every
   slot s, the target of RPT[s] is the row X named by a copy whose FPT[X]
   now names s, or empty. Two such rows are a table fault as above. Both
   copies of RPT[s] are written with the target when either differs from
   it. A kept entry sends ``INSTALL_FILTER`` for X and s to rhm_remap and
   counts the slot as occupied. A row whose FPT line is lost may still be in
   s, so it is treated as a row whose FPT names s, and the loss is reported.
   When an entry has such a row, or two rows whose FPT names s, RPT[s] is
   left as it is, each of these rows sends ``INSTALL_FILTER`` for itself and
   s, and the slot is counted once. For example, a row X in slot S whose FPT
   line reads bad in both copies keeps its filter bit, so its requests walk
   FPT and leave with ``error`` set instead of going to X's home row.
3. When every write is acknowledged, a half with an occupied slot goes to
   the drain state, a lost half stays lost and an empty one waits for the
   next boundary, and ``open_o`` rises.

The sequencer registers the row X it is working on, with the addresses of
its two FPT lines, when it picks X (the first row an entry names, and the
second in the cycle it moves to it). The commands of that row then come from
these registers, because the entry select and the FPT address behind it left
no time for the pointer unit's command decode in the same cycle. No cycle is
added.

The warm start reads each RPT line four times and, for each row a slot
holds, FPT[X] twice. With the tables empty it takes 4 x 2,560 line reads per
half in the full configuration.

After a warm start that lost no line, every row's two FPT copies agree,
every slot's two RPT copies agree, FPT[X] = S exactly when RPT[S] = X, every
row in a slot has its bit in that half's filter, and the location that the
tables name holds the row's latest data. The model checks exactly this when
the warm start ends. When a line is lost, the entries that the start cannot
check against it are left as they are, and their rows keep their places.
Every row in a slot still reads positive in rhm_remap, by its own filter bit
or because its half has a lost RPT line, so its requests reach the slot
through FPT or leave with ``error`` set.

Requests that were inside the block at the reset (in the pipeline, parked or
held) are lost. Transfers already accepted by the front end are performed as
usual.

The reset also loses the epoch, so the warm start cannot tell whether a half
that is empty was drained earlier in the current refresh window. Such a half
therefore waits for the next epoch boundary (see above). The model does not
check this.

Reset in the middle of a move
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writes that rhm_meta had sent to the front end before the reset land, and
those still inside rhm_meta are lost. So a copy of the tables in DRAM can
hold any prefix of the writes of a step, in each copy separately. The table
gives what a reset at each step leaves in DRAM and what the warm start that
follows does with it.

.. list-table::
   :header-rows: 1

   * - Reset during
     - DRAM
     - Warm start
   * - steps 1 to 3
     - S partly written, tables unchanged
     - no entry names S, X stays at P
   * - step 4
     - RPT[S] = X in none, one or both copies, FPT[X] unchanged
     - FPT[X] does not name S, so RPT[S] is cleared and X stays at P
   * - step 5
     - both RPT[S] = X, FPT[X] = S in none, one or both copies
     - the primary FPT decides between P and S, both hold X's data, and both
       tables are made to agree
   * - steps 6 and 7
     - both tables name S
     - X is in S
   * - step 8
     - RPT[P] cleared in none, one or both copies
     - FPT[X] names S, so what is left of RPT[P] is cleared
   * - step 5 of a return
     - FPT[X] cleared in none, one or both copies, RPT[s] = X
     - the primary FPT decides between s and home, both hold X's data
   * - step 8 of a return
     - RPT[s] cleared in none, one or both copies
     - FPT[X] is empty, so RPT[s] is cleared and X is at home
   * - the cold start
     - FPT partly empty, RPT unchanged, or FPT empty and RPT partly empty
     - every row an RPT entry names is placed by its FPT entry; a cold start
       should be run again
   * - either scan of the warm start
     - FPT or RPT copies partly repaired
     - the repairs are idempotent and FPT is repaired first, so the next
       warm start reaches the same decision

Note that from step 1 to step 7 the host cannot write X's data, because
its requests are held, so P and S hold the same data until the release.

Region size
-----------

AQUA bounds the migrations in one refresh window by ``tREFW / (t_AGG / B +
t_mov)``, where ``t_AGG / B`` is the time for the attacker to bring the next
of B banks' rows to the threshold and ``t_mov`` is the time of one move. We
take the hammering term as zero, the most conservative form, so the bound
depends on the copy alone. Here ``t_mov`` is 16 KiB over 19.2 GB/s, 853 ns,
and ``tREFW`` is 32 ms, which gives 37,500 moves in a window.

A half must hold the migrations of one epoch. The admission test allows at
most 4.5 moves per REF, 36,864 in an epoch of 8,192 REFs, and the full
check refuses the rest when ``refs_per_epoch`` is programmed higher or
epochs run long. We round 37,500 up to whole rows in each of the 64 banks
and to whole groups of 128 rows: 640 rows per bank, 40,960 slots per half,
81,920 in all, or 1,280 of the 131,072 rows of each bank (0.98%). With
returns counted, the sustained rate is about 18,750 migrations per epoch, so
a half is normally less than half full.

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
