rhm_meta: metadata line port
============================

rhm_meta is the only way the block reaches DRAM. It takes 64-byte line
requests from up to four clients (the row-count cache, the pointer-table walk,
the copy engine and the table initializer), checks each one against the rows
its client may touch, gives it one of ``META_TAGS`` port tags and sends it to
the controller front end. Responses come back in any order. rhm_meta finds the
owner by tag and returns the response to that client with the client's own
tag (``ctag``).

Every client has an input register and a head register. A request spends its
first cycle in the head being checked (region, table row, line conflict) and
can be granted from the next cycle on, so one client can issue a request every
two cycles. A DDR5 line transfer takes two cycles, so this matches the port.
One request is granted per cycle, chosen by round robin among the clients
whose head is ready. A head that has to wait holds back only the later
requests of its own client.

Two inputs arrive too late in the cycle to steer the choice: the answer to
the due query (``due_hit_i``) and the FIFO level (``fifo_meta_i``). The
round robin therefore picks a head as if the answer were 0 and the FIFO
level were that of the previous cycle, and a wrong guess vetoes the grant in
the same cycle. The vetoed client still loses its turn, so a head in a due
row that is picked every cycle cannot starve the other clients. The veto
only costs a cycle, and the credit rule below holds with the current FIFO
level.

The veto is kept off the wide load enables of the output and the tag table.
The output register and the skid register behind it load the picked head
(or zero) in every cycle they are free, and only their valid bits follow the
grant. The granted entry is held for one cycle in a register of its own
(``alloc_q``) and reaches the tag table in the cycle after, so the table's
write enables come from a register. While the entry is on its way, the line
checks compare against ``alloc_q`` as well, and the time-out scan and the
response path treat the tag as not yet written. The compare of a head with
``alloc_q`` is made one cycle early, in the grant cycle: each client's next
head (the one it keeps or the one it loads) is compared with every head, and
the round robin's pick chooses the result into a register, which is used
only when that pick was granted. Compared in the cycle it is used,
the head's line bits fed the grant through a compare that also drives the
tag table's 64 line compares, and that path missed 600 MHz (``make synth``). The request reaches the front
end only in the cycle after the grant, and its response passes the response
input register, so a real response always finds the entry in the table.

The unit is split in three modules. rhm_meta holds the client heads, the
grant, the credits and the response path. rhm_meta_region registers the
region bounds and checks each head row against them. rhm_meta_tags holds the
tag table with ``alloc_q``, the free-tag choice, the time-out scan, the
zombie and dead bits and the start-up period. Their shared types are in
``rhm_meta_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cfg_i``
     - in
     - static configuration; ``table_base``, ``quar_base`` and
       ``meta_timeout`` are used
   * - ``creq_valid_i``, ``creq_ready_o``, ``creq_i``
     - in, out, in
     - one valid/ready request stream per client (``meta_creq_t``),
       indexed by ``meta_client_e``
   * - ``crsp_valid_o``, ``crsp_ready_i``, ``crsp_o``
     - out, in, out
     - one valid/ready response stream per client (``meta_crsp_t``)
   * - ``meta_req_valid_o``, ``meta_req_ready_i``, ``meta_req_o``
     - out, in, out
     - requests to the front end (``meta_req_t``), from a register
   * - ``meta_rsp_valid_i``, ``meta_rsp_ready_o``, ``meta_rsp_i``
     - in, out, in
     - responses from the front end (``meta_rsp_t``); ``meta_rsp_ready_o``
       comes from a register and is high whenever the internal skid
       register is empty
   * - ``meta_idle_i``
     - in
     - the front end holds no request or response of the block
   * - ``fifo_meta_i[r]``
     - in
     - metadata ACTs of rank ``r`` held by the tracker
   * - ``due_query_valid_o``, ``due_query_o``
     - out
     - row whose due state is asked this cycle
   * - ``due_hit_i``
     - in
     - answer to the query of the previous cycle
   * - ``room_i[b]``
     - in
     - bank b's queue has room for one more chain
   * - ``err_o``, ``stat_o``
     - out
     - one-cycle report pulses, one cycle after the event

While ``rst_ni`` is low ``creq_ready_o`` and ``meta_rsp_ready_o`` are low and
nothing is issued. Both readies rise at the first clock edge after reset.

Client regions
--------------

Regions are ranges of rows, the same in every bank. ``tb`` is
``cfg.table_base`` and ``qb`` is ``cfg.quar_base``. Offsets are those of
``rhm_cfg_pkg``.

.. list-table::
   :header-rows: 1

   * - Client
     - Rows it may access
   * - ``CLIENT_RCC``
     - ``[tb + RCT_ROW_OFFSET, tb + RCT_ROW_OFFSET + RCT_DRAM_ROWS)``
   * - ``CLIENT_WALK``
     - ``[tb + FPT_ROW_OFFSET, tb + FPT_ROW_OFFSET + 2 * FPT_DRAM_ROWS)``,
       the FPT and its mirror
   * - ``CLIENT_INIT``
     - ``[tb, tb + TABLE_ROWS)``, every table row
   * - ``CLIENT_COPY``
     - ``[0, qb + 2 * QUAR_ROWS_PER_HALF)``, the home rows below ``qb`` and
       both quarantine halves, and
       ``[tb + FPT_ROW_OFFSET, tb + TABLE_ROWS_USED)``, the FPT, RPT and their
       mirrors

A request outside its client's regions is never issued. The client receives
``CRSP_REFUSED`` with its ``ctag`` and ``ERR_META_REGION`` pulses. At most one
request is refused per cycle, so every refusal has its own pulse.

Grant conditions
----------------

A checked head is granted when all of the following hold:

- no outstanding request (including a timed-out one, see below) is to the
  same line;
- its row is not a table row (``[tb, tb + TABLE_ROWS)``), or the last due
  query for it answered 0, or it is ``BURST_NEXT`` or ``BURST_LAST``;
- for a request that can open a row (every burst marker except
  ``BURST_NEXT`` and ``BURST_LAST``), the requests of rhm_meta to that rank
  granted and not yet answered plus ``fifo_meta_i[rank]`` are below
  ``META_CREDITS``;
- no other client holds a burst on its bank;
- for a row-opening request of any client but the row-count cache, its bank
  has room in the mitigation queue (``room_i``);
- a tag is free, the start-up period after reset is over, and the output
  register can take it.

Requests of one client leave in the order the client sent them. Requests of
different clients to one line leave one at a time, and their order is free.

Due table rows
--------------

Every cycle rhm_meta asks rhm_mitq about one head, chosen by round robin
among the heads that may need it, and uses the answer in the next cycle. The
answer is kept with the head and refreshed whenever its turn comes again, so
it is at most about ``2 * NUM_META_CLIENTS`` cycles old when the head is
granted. The queue answers per row: a head waits while its own table row is
due, has a job in flight or has a due event on its way, and heads of every
client to other rows go ahead. Requests to rows outside the table rows never
wait for a due row, because the copy engine must read a due home row to
migrate it.

The hold is safe because the mitigation of a table row never waits for the
row-count cache, which itself may wait here. A due table row is dispatched
on a lane of its own, its victims are rows that the tracker counts exactly
and never sends to the cache, its refreshes run on injection credits that
only those rows hold, and its decrement goes to the exact counters. The
mitigation document gives the bound, in cycles, from the ACT that makes a
table row due to the retirement of its job, and with it the longest wait of
a request here.

For example, after a block reset every bank's RCT row is due at its first
ACT. The cache's next write to that row waits here, and the cache stops
taking the tracker's operations for a while. The row's job refreshes its
neighbors on the table lane meanwhile, whatever the cache holds, and once it
retires the write goes ahead. In ``top_dr08_rcc`` (``make test``) no tracker
operation waited longer than 482 cycles for the cache.

Room in the mitigation queue
----------------------------

A metadata ACT is not held by act_allow, and in fail-safe mode the first one
to a group not seen since makes its row due and can start a chain of victim
refreshes in the queue. ``room_i[b]`` is high while bank b's queue could
still hold one more such chain (the mitigation document, Room for metadata
seeds), and a row-opening request to a bank whose bit is low waits. The bit
is registered in rhm_mitq and decoded by the head's bank here, so it needs no
late veto. ``BURST_NEXT`` and ``BURST_LAST`` open no row and never wait for
room, so a burst that has started always finishes and unlocks its bank.

The requests of the row-count cache never wait for room. A bank regains room
only by dispatching its due rows, and a job of the other lane retires on
injection credits that the tracker frees as the cache takes its operations,
so a held cache request could stop the very dispatch that would release it.
The pointer walk, the copy engine and the table initializer are on no such
path. The one exception is the quarantine's own mitigation job, whose move
reads and writes the bank, and rhm_mitq reports room for a bank while that
job is in flight. The cache opens only RCT rows, and each of them is a seed
at most once per drop of the seen state, because its requests wait for the
row's job through the due query.

Row bursts
----------

A burst is ``BURST_FIRST``, any number of ``BURST_NEXT`` and ``BURST_LAST``,
all to one row of one bank and sent back to back by one client. Granting
``BURST_FIRST`` locks the bank for that client, and refusing or granting
``BURST_LAST`` unlocks it. Requests of other clients to a locked bank wait.
Requests to other banks go ahead. The client must finish every burst it
starts, or the bank stays locked.

Credits
-------

The credit count of a rank rises when a row-opening request to it is granted
and falls one cycle after its tag is freed, so a request still in the output
register already counts. The cycle of delay keeps ``crsp_ready_i``, which
decides whether a response is taken, away from the count. A timed-out
request keeps its credit until its tag is freed, because its ACT may still be
in the tracker's FIFO. The room left under ``META_CREDITS`` is held in a
register next to the count, so ``fifo_meta_i`` meets only one short compare.

Responses
---------

.. list-table::
   :header-rows: 1

   * - Front-end status
     - Client status
     - Statistic
   * - ``RSP_OK``
     - ``CRSP_OK``
     - ``STAT_RSP_OK``
   * - ``RSP_CORRECTED``
     - ``CRSP_CORRECTED``
     - ``STAT_RSP_CORRECTED``
   * - ``RSP_UNCORR``
     - ``CRSP_UNCORR``
     - ``STAT_RSP_UNCORR``
   * - ``RSP_POISONED``
     - ``CRSP_POISONED``
     - ``STAT_RSP_POISONED``
   * - none within ``meta_timeout`` cycles
     - ``CRSP_TIMEOUT``
     - none (``ERR_META_TIMEOUT``)
   * - request outside the client's regions
     - ``CRSP_REFUSED``
     - none (``ERR_META_REGION``)

Write responses carry the status of the write and data that the client
ignores. A response whose tag has no outstanding request is dropped and
``ERR_META_TAG`` pulses. All responses share one path, so a client that holds
``crsp_ready_i`` low also holds back the responses of the other clients.

Time-outs and late writes
-------------------------

Each tag records the cycle it was granted. A scan visits one tag per cycle
and completes a tag whose age has reached ``cfg.meta_timeout`` as
``CRSP_TIMEOUT``, so a time-out is reported between ``meta_timeout`` and
``meta_timeout + META_TAGS + 3`` cycles after the grant, later only when the
client's response register is full at that moment. ``meta_timeout = 0``
disables time-outs.

The scan has four stages: it reads the entry, takes its age, compares it and
then completes the tag. The age is taken one cycle after the read, which
makes up for one of the extra stages. A freed tag stays invalid for at least
one cycle before it is granted again, so the scan drops a tag that it finds
invalid in any stage, and a tag that stays valid still holds the request
that was read.

A timed-out request keeps its tag and its line. We call it a zombie. While a
zombie exists, no request can reach its line, because the line check counts
it like any outstanding request. Requests to other lines keep issuing. The
zombie ends in one of two ways:

- its late response arrives. It is dropped, ``ERR_META_TAG`` pulses and the
  tag is freed;
- nothing has left the output register for two cycles, ``meta_idle_i`` is
  high and the response input register is empty. The front end then holds
  nothing of ours, so no zombie of that moment can ever be answered. Those
  zombies are marked dead, and the scan frees each one it passes. The
  response register must be empty too, because a late response waiting there
  would otherwise meet the tag after it is granted again. A zombie made
  later waits for the next such moment.

Under steady traffic the port is rarely quiet, so a zombie whose answer is
lost can hold its tag and a credit of its rank for a long time. Each such
zombie takes one of the ``META_TAGS`` tags. The line stays blocked, which
the late-write rule needs.

This closes the case of a count write that lands late. Say the RCC writes
count 5 for row Y, and the write times out. The RCC then treats the line as
``t_h - 1`` (on ``CRSP_TIMEOUT``) and rewrites it, and later writes 20. If the
old write could land after the rewrite, Y would go back to 5. With the zombie
rule, the rewrite waits until the old write has landed or is known to be
lost, so the line ends at 20.

Reset
-----

After reset rhm_meta issues nothing, and it drops every response without a
report, until ``meta_idle_i`` is high. A response from before a block-only
reset can therefore never meet a tag reused after it. Requests from clients
are accepted from the first clock edge after reset and wait in the heads.

Requirements on the front end
-----------------------------

- ``meta_idle_i`` is high only when every request accepted at least two
  cycles earlier has been answered or dropped and no response is offered.
- The front end must not hold back responses of a burst until its
  ``BURST_LAST`` arrives, because issue can stall inside a burst.

Reports
-------

.. list-table::
   :header-rows: 1

   * - Bit
     - Pulses when
   * - ``ERR_META_REGION``
     - a request is refused
   * - ``ERR_META_TAG``
     - a response with no live outstanding request is dropped, outside the
       start-up period
   * - ``ERR_META_TIMEOUT``
     - a request completes as ``CRSP_TIMEOUT``
   * - ``STAT_RSP_*``
     - a response is passed to its client

Verification
------------

The testbench (dv/unit/meta) drives four clients with random requests on a
few lines, bursts, requests outside the regions and random response
backpressure. A front-end model accepts with random backpressure, answers
out of order with random latency and status, keeps the line data, and can
hold a response past the time-out (late) or drop a request (lost). Every
request carries a serial number in its data, so the testbench matches what
reaches the front end to what each client sent, and checks every response
against what the front end returned. It also checks the rules above at the
port: one request per line and one owner per tag at the front end, per-client
order, no interleaving inside a burst, no request to a row due for more than
40 cycles, credits, nothing issued before idle after reset, and the count of
every report pulse.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``meta_random``, ``meta_random_low``, ``meta_reduced``
     - mixed traffic, region refusals, due rows, bursts, random FIFO levels
   * - ``meta_errors``
     - late and lost responses, every response class, unknown tags
   * - ``meta_late_write``
     - the late-write case above, with a late and with a lost write, and a
       zombie that blocks only its own line while requests of every client
       to other lines complete
   * - ``meta_reset``
     - resets in mid-traffic, requests in the first cycle after reset,
       responses from before a reset whose tags are reused
   * - ``meta_directed``
     - a long-due row that holds only its own client, two clients on one
       line, the credit limit at every FIFO level
   * - ``meta_room``
     - a bank without room holds a row-opening request of the copy engine
       for 300 cycles, while the cache's request to that bank and a walk
       request to another bank leave, and the held request leaves once the
       room comes back
