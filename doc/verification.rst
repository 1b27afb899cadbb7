Top-level verification
======================

The top-level testbench puts ``rhm_top`` between behavioral models of the
parts it talks to: a scheduler that issues DDR5 commands and reports them on
the observed stream, a controller front end on the metadata port, a host that
sends requests, and a device whose disturbance and rolling refresh are played
by the reference model's oracle. Everything is written from the interface
specification and the reference model's API. The one signal that the checks
take from inside ``rhm_top`` is the hot-row log stream (``log_valid``,
``log_evt``), which software can also read through the log registers. The
cover points take a few more (see Coverage). Expected values come
from the reference model (tracker, due rows, oracle) or from the testbench's
own bookkeeping (request order, handshakes, reset rules), never from the
design.

The testbench builds on each of the four shipped builds, through its own
file list:

.. list-table::
   :header-rows: 1

   * - Testbench file list
     - Build
   * - ``dv/top/rhm_tb_full.f``
     - ``rtl/rhm.f``, the default build with the quarantine and PRAC
   * - ``dv/top/rhm_tb_quar.f``
     - ``rtl/rhm_noprac.f``, without PRAC
   * - ``dv/top/rhm_tb_prac.f``
     - ``rtl/rhm_noquar.f``, without the quarantine
   * - ``dv/top/rhm_tb.f``
     - ``rtl/rhm_base.f``, without both

The testbench takes the features that are built from ``HAS_QUAR`` and
``HAS_PRAC`` of the configuration package, and checks them against
``HWCFG`` after the first reset. What is switched on comes from the test.
Each test sets its knobs for the quarantine and PRAC, and the set-up writes
them before ``CTRL.ENABLE``: ``QUAR_KEY`` and ``QUAR_CTRL`` (``ENABLE`` only
when the test wants migrations, ``WARM`` as it asks) where the quarantine is
built, and the PRAC registers, with ``PRAC_CTRL`` 0 unless the test uses a
mechanism, where PRAC is built. A test that switches on a feature that the
build lacks stops at once. Where the quarantine is built, its start runs
whether or not migrations are on, and the set-up waits for ``req_ready_o``
to rise, which ends it. The reference model is told whether migrations are
on (``rhm_model_set_migrations``), and a move while they are off counts as
a remap mismatch.

Every test runs the reduced configuration (``RHM_CFG_REDUCED``: 2 ranks, 4
banks per rank, 8,192 rows per bank) from a random initial state with
assertions on, with backpressure on every port that has a ready. The epoch is
shortened by programming REFs_per_epoch, and the device's refresh window is
set to the same number of REFs, so that every row is still refreshed once
per epoch. Each test programs the registers and sets enable first, because
the block leaves reset disabled, with ``act_allow_o`` low.

Structure
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/rhm_tb.sv``
     - The block and the models, the reset-state and handshake checks on the
       block's outputs, and the cycle watchdog
   * - ``dv/top/rhm_tb_env.svh``
     - Set-up, reset, register programming, directed hammering, the
       act_allow measurement and the end-of-test checks
   * - ``dv/top/rhm_tb_tests.svh``, ``dv/top/rhm_tb_prac_tests.svh``,
       ``dv/top/rhm_tb_ecc_tests.svh``, ``dv/top/rhm_tb_hazard_tests.svh``,
       ``dv/top/rhm_tb_sched_tests.svh`` and the other ``*_tests.svh``
     - The test sequences, one of which ``+test=NAME`` selects at run time,
       so that every top-level test of a build runs on one compiled model.
       Each file has a dispatch task for its own names, and ``run_test`` in
       ``rhm_tb.sv`` asks each in turn, so a new file of tests adds its
       include and one call there
   * - ``dv/top/rhm_tb_sched.sv``
     - Scheduler model
   * - ``dv/top/rhm_tb_meta.sv``
     - Front-end model on the metadata port
   * - ``dv/top/rhm_tb_device.sv``
     - Device side: feeds the reference model, checks the throttle rules and
       matches refresh ACTs to the dispatches in the hot-row log. Its
       assertion ``DueActsWithinSlack`` counts the ACTs of every source that
       each row takes after the reference model makes it due, until its
       mitigation takes effect, and fails above slack - 1
   * - ``dv/top/rhm_tb_host.sv``, ``dv/top/rhm_tb_reqsb.sv``
     - Host request generator and request-path scoreboard
   * - ``dv/top/rhm_tb_apb.sv``, ``dv/top/rhm_tb_regs_pkg.sv``
     - APB4 master and the register addresses it uses
   * - ``dv/top/rhm_tb_pkg.sv``
     - Knobs, DDR5 timings, the device data and the host's values, shared
       queues and statistics
   * - ``dv/top/rhm_tb_cover.sv``
     - The cover points of the test plan (see Coverage)
   * - ``dv/top/rhm_tb_cov_tests.svh``
     - Test sequences for cover points that the other tests leave open

The scheduler is a closed-page model. Each request that leaves the block
becomes one demand ACT, and a PRE follows after tRAS. It keeps tRC (30
cycles), tRAS (20), tRP (10), tRRD_S (2), tFAW (8), tREFI (2,340 cycles, or
1,170 with fine-granularity refresh), tRFC (177, or 96), tRFCsb (78) and the
self-refresh and power-down exit times. It never puts two ACTs to one rank
less than two cycles apart, and by default no two ACTs on the subchannel
either. Refresh is REFab per rank, or REFsb per bank index, with optional
postponement up to a programmable count. Self-refresh and power-down are
entered on a test's request, or at random on an idle rank. A demand ACT in
cycle c is chosen on the value of ``act_allow_o`` in cycle c - 2, the latest
that the interface allows, and ``act_stop_o`` is read the same way.
Injected and metadata ACTs take the ACT slot oldest first, and demand ACTs
only when neither is ready. A strict priority of injections would starve the
metadata ACTs of a bank during a fail-safe chain and time out its RCT writes. A refresh-row injection becomes an ACT and a PRE with source injected,
and an RFM injection waits for its banks to close. The scheduler records the
longest time from the first cycle an injection is valid to its ACT.

In its late mode the scheduler takes the legal worst case of the injection
bound (interface specification, Injection port), which it sums from its own
timings (2,189 cycles). Each rank postpones its REFs until it owes five and
then issues them back to back, and each refresh-row injection is held until
512 cycles before its deadline, the room left for a row burst that holds the
bank and for the injections ahead of it. When that would put the ACT inside
the rank's next REF burst, the injection goes right after the burst if that
is still in time, and otherwise 512 cycles before the burst begins.

The device holds the 64-byte data of every line that anything has touched,
and a line never written reads as zero. A request that the scheduler accepts
from ``req_o`` is performed at once at its translated location. A write
stores a fresh value (its write number and host line), and a read must find
the value of the last write to its host line. That value is kept per host
row and column, so a write that is lost or goes to the wrong place fails the
next read of its line. Requests that leave with ``error`` set are not
performed.

The front end accepts metadata requests with random backpressure, asks the
scheduler for a metadata ACT of the line's row (one for a whole row burst),
and answers at least 4 cycles after that ACT, after a random latency, in
random order. A metadata read takes the line's data when it is accepted, and
a write lands when it is answered, so every request-path transfer accepted
earlier is performed before the access (rule 1 of the metadata port) and a
transfer accepted later is not copied. The ACT of a row burst first
completes every demand transfer to its row that the scheduler still holds,
inside that activation, whatever ``act_allow_o`` says (rule 2). Only the
quarantine's row bursts may reach rows outside the reserved region. Each
pointer-table entry that a write lands on goes to the reference model, and a
pointer entry written with a partial byte mask fails. A test can make a
pointer line answer every read as uncorrectable or out of range (every byte
255) until it is written. When DRAM is powered up in a build with the
quarantine, the pointer rows hold random values, which the cold start must
clear. The
front end stores line data with byte masks and the poison bit, and it
poisons every line of a row that the oracle reports as flipped. On a test's
command it answers the next RCT reads as corrected, uncorrectable, poisoned
or with out-of-range counts (every byte 255), withholds an answer past the
block's time-out and sends it late, or sends a response whose tag is not
outstanding. ``meta_idle_i`` is high only while it holds nothing of the
block's.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - No oracle violation and no device flip; no estimate below the true
       count (reference model)
     - Every observed command
   * - Mitigations per row and epoch: every reported mitigation is due or
       proactive in the model, no due row is missing at the end, and no due
       row takes slack or more ACTs before its mitigation takes effect
     - Each whole set of refresh ACTs, and the end of the test
   * - A demand ACT to bank b only if ``act_allow_o[b]`` was high in one of
       the last three cycles, and no ACT with ``act_stop_o[b]`` high for
       three cycles
     - Every observed ACT
   * - Each request leaves once, unchanged, one cycle after acceptance, in
       arrival order, with ``error`` set exactly for the table groups, and
       translated as the model's remap table says
     - Request output, builds without the quarantine
   * - Each request leaves once, with its column and direction, after every
       earlier request to its row, exactly at the location that the model's
       remap table gives for its row at that time, with ``error`` set exactly
       for the reserved region (and then untranslated) or for rows of a
       pointer line that a test has made bad in both copies
     - Request output, builds with the quarantine
   * - Every read finds the latest value written to its host line
     - Request output
   * - FPT names a slot only after both copies of that slot's RPT entry name
       the row, an RPT entry changes only after both FPT copies of its old
       row have moved away, no move goes into an occupied slot or a slot
       used earlier in the epoch, and a start leaves the tables empty (cold)
       or consistent (warm)
     - Every pointer entry that lands, and the end of each start
   * - Metadata requests only to the reserved region, never two to one line,
       no tag reused while outstanding, nothing issued after a reset before
       ``meta_idle_i`` was high
     - Metadata request port
   * - No row moved while ``QUAR_CTRL.ENABLE`` is 0 (reference model)
     - Every FPT entry that lands
   * - ``act_stop_o`` low unless PRAC is built and ``ALERT_EN`` or
       ``RAA_EN`` is set, and no RFM injected unless PRAC is built and a
       mechanism is set
     - Every cycle
   * - Valid held with a stable payload until ready on every output
     - Every cycle
   * - In reset: every valid, ready and APB response output low,
       ``act_allow_o`` and ``act_stop_o`` low
     - Every cycle in reset
   * - No APB access left without PREADY for 64 cycles, no refused write of
       a programming step
     - Every access
   * - A cycle watchdog stops a hung test
     - Every cycle

Mitigations are not visible as such at the ports, so the testbench takes
each dispatch from the hot-row log (bank, row and dispatched count) and
waits for its refresh ACTs. It computes the victims itself, through the
model's swizzle at the blast radius in force: rows at distance 1, or 1 and 2,
in physical order, fewer at a bank's edge. Each refresh ACT counts for the
oldest job of its bank that still waits for that row, as in the block. Once
every victim of a job has been seen, the row is reported to the model with
the dispatched count, or with 0 if an epoch boundary came in between, because
the block then drops the decrement. A reset loses every job. The refresh
injections that the scheduler accepted before the reset are still issued,
and their ACTs are counted apart and reported to no one. The summary line
gives those, refresh ACTs that match no job, and jobs never completed.

Tests
-----

Every test ends by stopping traffic, letting every queue and every mitigation
in flight finish, and running the model's final check. It prints
``PASS <test>`` or fails with ``$error`` or ``$fatal``.

Every top-level test runs on the default build under its own name. The base
tests below run there with migrations off and every PRAC mechanism off, so
that they test the tracker and victim refresh as in the build without both.
Each reduced build runs its register test and a few of the others under the
test's name with the build appended (``top_uniform_base``,
``top_q_migration_noprac``, ``top_prac_fixed_noquar``), to show that the
build works.

.. list-table::
   :header-rows: 1
   :widths: 18 52 18 12

   * - Test
     - Stimulus and what it checks
     - Measures
     - Review finding
   * - ``top_uniform``
     - Uniform random requests at about one ACT every two cycles (0.47
       demand ACTs per cycle), which is half the peak rate of the observed
       stream (``top_peak_rate`` runs at the peak), at T_RH 500, with 64 REFs
       per epoch so that a group receives about 136 ACTs per epoch as in the
       full size. tRC is shortened to 10 cycles because 8 banks could not
       carry that rate otherwise. 1% of the
       requests go to the table groups. Fails if act_allow is low on 1% or
       more of the cycles on any bank, or if the demand rate falls below
       0.45 ACTs per cycle.
     - act_allow low fraction (worst bank and any bank), demand ACT rate
     -
   * - ``top_epoch_edge``
     - T_H - 1 ACTs single-sided in one bank and double-sided in another,
       ending just before a boundary, then T_H - 1 and more after it, twice.
     -
     -
   * - ``top_epoch_edge_act``
     - On the default build, a row at T_H - 1 takes its T_H-th ACT in the
       cycle right before the REFab that completes the epoch (the scheduler
       holds that request for it), then slack + 2 more. The model makes the
       row due in the old epoch, and the block must mitigate it, holding the
       extra ACTs back. Fails if the scenario is not reached in three epochs.
     -
     -
   * - ``top_half_double_r1``, ``top_half_double_r2``
     - The near aggressors are brought to T_H - 2 by demand, then the far
       aggressor is hammered to three times T_H, so that its own victim
       refreshes push the near aggressors over T_H. Blast radius and device
       radius 1, and 2.
     -
     -
   * - ``top_many_sided``
     - Eight aggressors two rows apart in one bank, each to three times T_H,
       then six in every bank at once, each to twice T_H.
     -
     - DR-05
   * - ``top_wave``
     - Pools of eight rows in two banks brought to T_H - 1, then eight rounds
       of one ACT per row, so that more rows are due than the queue holds.
     -
     - DR-05
   * - ``top_meta_errors``
     - Hot groups in every bank keep the RCT lines moving. Corrected,
       uncorrectable, poisoned, out-of-range, timed-out and unknown-tag
       responses are forced on RCT reads, and RCT writes are acknowledged
       (and land) only after the block's time-out. Fails if any class found
       no access.
     - Late responses, unknown tags sent
     - R2-6
   * - ``top_thresholds``
     - T_RH lowered to 300, slack raised to 12, T_G set above T_H, then all
       back to their defaults, one per epoch, under hot traffic and a
       double-sided attack. The device threshold stays at 500 and the model
       checks the bound across each change.
     -
     -
   * - ``top_refresh_modes``
     - REF postponement up to 4, self-refresh of each rank and of both, and
       random power-down, under hot traffic and an attack. Power-down runs
       at 10% traffic, because the scheduler enters it only on a rank with
       no demand queued. Then rank 1 falls eight REFs behind through a
       self-refresh, and rank 0 enters self-refresh once it has the REFs of
       the epoch, so that the boundary comes while rank 0 is in
       self-refresh. Fails if no power-down was entered or rank 0 was not in
       self-refresh at that boundary.
     -
     -
   * - ``top_fgr``
     - Fine-granularity refresh, with REFsb for one epoch.
     -
     -
   * - ``top_reset_warm``
     - Four resets of the block alone in mid-traffic, from 1 to 30 cycles
       long. In the first cycle after each reset a metadata ACT from before
       the reset is observed, the held host request and any pending metadata
       response are offered, injection is ready, and an APB read starts.
       Fail-safe mode stays on.
     -
     - DR-09
   * - ``top_reset_cold``
     - The same with the front end, DRAM and device restarted as well, and
       the cold-boot register written.
     -
     -
   * - ``top_dr03``
     - Forty hot groups in two banks, so that RCT traffic activates the
       table rows, while injections are held back for 4,000 cycles at a
       time and then released. No tracker overflow may be reported. Fails if
       the scenario did not produce metadata ACTs and injections.
     -
     - DR-03
   * - ``top_dr05``
     - Seven rows of one bank in hot groups brought to T_H - 1, the row-count
       cache thrashed, then one ACT each, so that they resolve as due
       through misses at the same time.
     -
     - DR-05
   * - ``top_dr08``
     - Four resets of the block alone while metadata reads are outstanding
       with 200 to 600 cycles of latency. Responses from before the reset
       arrive after it. Nothing may be issued before ``meta_idle_i`` is
       high.
     -
     - DR-08
   * - ``top_dr09``
     - A victim collects T_H - 2 ACTs from its neighbor before a boundary and
       T_H - 4 after it, with its rolling refresh placed mid-epoch. Then the
       block alone is reset and the other neighbor of the aggressor is
       hammered, so that victim refreshes activate the aggressor.
     - Victim disturbance before the reset
     - DR-09
   * - ``top_dr10``
     - Seven banks throttled by pools of rows at T_H - 1, with hot traffic
       and injection backpressure, and a chain in the eighth bank where one
       mitigation makes two rows due. No tracker overflow may be reported.
     -
     - DR-10
   * - ``top_dr11``
     - One ACT per cycle, alternating ranks, with auto-precharge, tRC of 8
       cycles and hot traffic. No tracker overflow may be reported.
     - Demand ACT rate
     - DR-11

Quarantine tests
----------------

These tests run on the default build with migrations on. Each ends as
above, with no oracle violation and no device flip at the device threshold of
T_RH 500, and with the data and pointer-table checks. Each fails if the
scenario did not happen (for example no migration, no onward move or no
return), so that a test never passes on a block that does not move rows.
Every base test also runs under its name with ``_quar`` appended, with
migrations on.

.. list-table::
   :header-rows: 1
   :widths: 20 62 18

   * - Test
     - Stimulus and what it checks
     - Review finding
   * - ``top_q_migration``
     - Six rows in each of four banks hammered past T_H in turn, three times,
       with reads and writes of their first four lines, over four epochs, so
       that halves are drained and rows return.
     -
   * - ``top_q_half_double``
     - 24 rows moved, so that slots fill three rows of every bank. In bank 2
       the occupants of the lower two slot rows are brought to T_H - 2 and
       the third is hammered to three times T_H, so that its moves and victim
       refreshes activate its neighbors in the quarantine. Blast radius 2.
     -
   * - ``top_q_quar_hammer``
     - Twelve moved rows hammered in turn to twice T_H inside the quarantine,
       so that they move onward, with reads and writes.
     -
   * - ``top_q_juggernaut``
     - One row hammered to T_H eight times over, with its home neighbors
       between the rounds, so that it moves again and again and the copies'
       and pointer lines' ACTs add to the counts.
     -
   * - ``top_q_ptr_errors``
     - After eight rows of bank 6 have moved, the primary FPT line of one reads
       uncorrectable and the primary RPT line of another reads out of range,
       and the block alone is reset and warm-started. Right after the start,
       while the pointer cache is empty and the drain has not reached them,
       the two rows in the highest slots are read: the primary FPT line of
       one is bad, so its walk must use the mirror and ``STAT_PTR_REPAIR``
       must count, and both FPT copies of the other are bad, so its request
       must leave with ``error`` set and ``ERR_PTR_FATAL`` must be raised.
       The model enters fail-safe mode when that request leaves.
     -
   * - ``top_q_reset_warm``
     - Six resets of the block alone, each a few cycles after the front end
       sees a step of the hammered row's own move: the copy read of its
       location, an RPT entry naming it, or the first FPT entry that moves
       it. The first three resets come during migrations and the last three
       during onward moves of rows already away, and the test fails unless
       the tables record at least four migrations and one onward move. A
       warm start follows each reset, and the host request held through the
       reset is offered in the first cycle after it. Fail-safe mode after the
       reset takes no migration, so each step waits for the second boundary
       after its reset before the next begins, and a migration that a half
       still draining at its boundary refuses is tried again from the next
       boundary. The epoch is 12 REFs.
     - R2-2
   * - ``top_q_reset_cold``
     - A reset of the block alone while a migration is copying, with four
       rows away, then a cold start. Every row must be home and the tables
       empty, and after fail-safe mode has ended two more rows must move.
     -
   * - ``top_q_bloom_clear``
     - Six rows moved in one epoch. Through the next epoch, in which they
       return and their half's filter is cleared, a write and a read of the
       same line of each are sent back to back with no backpressure, so that
       a read overtaking its write finds the old value.
     - R2-5
   * - ``top_q_dr06``
     - Bank 7 throttled by a pool at T_H - 1 while one row is written three
       times T_H over, so that its copy is requested while demand writes to
       it wait for ``act_allow_o``. Fails if no demand transfer was
       completed inside a copy's burst.
     - DR-06
   * - ``top_q_dr12``
     - At T_RH 128 (T_H 56) and 128 REFs per epoch, eight rows of every
       bank hammered in turn through a whole epoch, so that migrations and
       onward moves take every slot of the current half. Fails if the half
       took more or fewer than its 256 slots in the epoch, or if
       ``STAT_QUAR_REFUSED`` counted no refusal.
     - DR-12
   * - ``top_q_dr13``
     - One row of every bank hammered past T_H at four points of the epoch,
       so that the admission budget shrinks as REFs pass. Refused jobs must
       still be refreshed.
     - DR-13
   * - ``top_q_latency``
     - See below.
     -
   * - ``top_q_hold_stall``
     - Four rows of different banks, each sent ``2 T_H + 60`` requests back
       to back with no other traffic, so that each moves while its requests
       keep coming. Fails if a row did not move, or if the longest run of
       ``req_ready_o`` low passes the bound of the interface specification
       (request path), computed from the longest metadata response and the
       longest refusal of ``req_o`` seen in the test. It prints how many
       requests of the row were inside the block when the longest run began.
     -

The latency test moves eight rows, waits until nothing is in flight, clears
the statistics, and sends requests to moved and never-moved rows with
``req_ready_i`` always high. For each request it measures the cycles from
acceptance to the first cycle on ``req_o``. At the end of the window, with
nothing inside the block, the rule checked is:

- the requests that took 1 cycle are exactly as many as ``STAT_BLOOM_NEG``
  counted, so every Bloom-negative request took 1 cycle;
- the requests that took 2 or 3 cycles are no more than ``STAT_PCACHE_HIT``
  counted, and the hits beyond them are no more than the slow requests
  accepted while an earlier slow request of their row was still inside
  (a hit parks behind its row's walk, rule 2 of the remap ordering), so
  every other pointer-cache hit took at most 3;
- the requests of rows never moved that took more than 1 cycle are no more
  than ``STAT_BLOOM_POS``, so they can only be filter false positives.

A window in which ``req_ready_i`` fell, or in which no hit was counted, fails.

Quarantine and PRAC together
----------------------------

These tests run on the default build with migrations on and end with the
checks above and those of the PRAC tests: every back-off answered with its
RFMs in time, and no ACT of any source after the alert's window or at
``RAAMMT``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and what it checks
   * - ``top_qp_alert_move``
     - Eight rows of different banks hammered past T_H in turn, with reads
       and writes of them. An alert (two RFMab per rank, window 20) is driven
       when the front end sees the copy read, the copy write, an RPT entry or
       an FPT entry of each move, in turn. Fails if fewer than 4 alerts came
       before their move's FPT entry landed, or fewer than 6 rows moved.
   * - ``top_qp_stop_walk``
     - Four pairs of rows in each of two banks moved, the two rows of a pair
       colliding in the pointer cache, so that requests taking turns between
       them miss and walk FPT. Meanwhile six other rows of the same banks are
       hammered past T_H, so that they move, with RAAIMT and RAAMMT both 16.
       The round of hammered rows is repeated on new rows, up to three
       times, until a copy burst's own ACT has taken its bank to the stop
       level. Fails if fewer than 20 walks were counted (``STAT_WALK``), fewer than
       three rows moved in the window, or ``act_stop_o`` never rose on a bank
       with a copy burst open or while a walk was outstanding.
   * - ``top_qp_fixed_drain``
     - Ten rows of one bank moved in one epoch, then the whole next epoch,
       in which the drain returns them, watched with fixed-interval RFMs
       every 700 cycles and reads and writes of the rows. Fails if a rank
       gets more or fewer RFMab than the interval allows (within 2), if the
       block's RFMab offers to a rank come more than the interval plus 64
       cycles apart, if the device goes longer than the interval plus the
       scheduler's injection bound (interface specification, Injection port)
       without one, or if the rows did not return.

Losses that name no rows
------------------------

Three causes of the global fail-safe mode have tests of their own in
``dv/top/rhm_tb_cov_tests.svh``. Each test clears ``IRQ_STATUS`` and
``STAT_FAILSAFE``, makes the block report the loss while neither rank has an
ACT in flight, and then runs uniform traffic and two hammered banks through
the fail-safe mode and two more boundaries to the usual final checks. The
module ``rhm_tb_fault`` watches the loss reports (``u_dut.loss_all``) for
every test that expects a loss, these three and the pointer-line tests
(``top_q_ptr_errors`` and ``top_cov_ptr_loss``, which expect ``LOSS_PTR``).
It samples them at the falling edge and tells the reference model of each
one with ``rhm_model_failsafe``, so that the model is in fail-safe mode
before the monitor gives it the commands of the report's cycle. In every
test, a ``LOSS_PTR`` report within 64 cycles of a time-out of both copies of
a pointer line is passed to the model the same way. The front end records a
read as timed out when it is still unanswered two cycles before the block's
time-out from its acceptance, because the block's count may start a cycle or
two apart. Two ranks in self-refresh past ``META_TIMEOUT`` can time out both
copies, as in ``top_refresh_modes_quar`` once the metadata port's timing
moved. It fails on
a cause that the test did not expect, or when the fail-safe level
(``u_dut.epoch``) is low in the next cycle. Each test fails if the loss was
never reported, if ``ERR_FAILSAFE`` (and ``ERR_MITQ_PARITY`` for the queue)
is not set, or if ``STAT_FAILSAFE`` differs from the number of cycles with a
loss report.

The block clears the seen state in the cycle after the report, so an ACT
shown on the observed stream one or two cycles before the report is counted
after the drop, in the careful case, while the model has already counted it
when it hears of the loss. ``rhm_tb_fault`` therefore sets the model's cycle
to the report's, and the model then counts those ACTs again as the block
does (see the reference model's document, Reset and fail-safe). These three
tests still make the report with the ranks quiet. ``rhm_tb_fault`` counts
the ACTs within three cycles of a report and the tests print the count.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus
   * - ``top_cov_loss_gct``
     - Two REFs an epoch at the default tREFI (4,680 cycles an epoch, above
       the floor of 3,136 that the tracker specification gives for the
       reduced size) and REF postponement up to 4. Six tREFI of demand in
       every bank make the scheduler owe REFs, and when the demand stops it
       issues them back to back, tRFC apart. An epoch inside that burst
       lasts about 354 cycles, less than the 784 cycles that the tracker's
       scrub needs on an idle rank, so ``LOSS_GCT`` is reported once.
   * - ``top_cov_loss_rcc``
     - With the ranks idle and out of fail-safe mode, 3,300 cycles after a
       boundary, the scheduler's tREFI is cut to 8 cycles and tRFC to 3 for
       160 cycles, which gives epochs of 16 cycles. The second boundary
       overruns both the row-count cache's scrub (``RCC_SETS`` free cycles)
       and the tracker's, and ``LOSS_RCC`` and ``LOSS_GCT`` are reported
       together. In the fail-safe mode that follows, REFs wait for the
       cache's scrub, so only ``LOSS_GCT`` follows (seed 1: one cache and
       three tracker reports). The programmed ``TREFI`` stays at its default.
       The cache's assertion on the scrub is switched off for this window
       (``$assertoff`` on ``u_dut.u_rcc``), as in ``rcc_scrub_gap``.
   * - ``top_cov_loss_mitq``
     - This is a fault injection, because no register reaches the slot RAM.
       With ``SWZ_XOR`` bit 12 set, logical rows 0 and 1 are table
       neighbours. Three ACTs of row 1 in bank 2 give the bank a valid slot,
       then ``rhm_tb_fault`` inverts bit 7 of the bank's word in the storage
       array of ``u_dut.u_mitq.u_slots`` (``g_rank[r].u_fields``), and the
       next ACT of the row makes the update stage read the bad word.

In the second simulator on a loaded machine the three runs took 100, 58 and
59 seconds. The first found one ``LOSS_GCT``, the second (run again with
the hold for the cache's scrub, 76 seconds) three cycles of reports (three
``LOSS_GCT``, one with ``LOSS_RCC``), and the third one
``LOSS_MITQ``, with no model error and no device flip in any of them.
Before that hold, when the cache reported at every boundary of the burst,
they also passed in Verilator, and a coverage run of the three alone
(``dv/scripts/coverage.sh top_cov_loss_gct top_cov_loss_rcc
top_cov_loss_mitq``) hit ``cg_failsafe.cp_cause`` 11 times for the tracker, 9
for the cache and once for the queue, and ``cp_on.during_failsafe`` 18 times.

Repeated losses
---------------

These tests drive losses again and again under hot traffic and check that
the block comes out of them. Short epochs are made by cutting the
scheduler's tREFI and tRFC for a burst, as in ``top_cov_loss_rcc``. A burst
starts only when no rank is inside a REF of normal length, and REFs still
owed at its end are dropped, so that no injection waits longer than the
scheduler's obligation of the interface specification (Injection port).
The ``_in_ref`` form starts each burst in the cycle after a REF of
normal length and runs it until 160 cycles after that REF ends. The rank in
the REF then works off the burst's first REFs 3 cycles apart while the
other rank goes on with its ACTs, so loss reports fall among ACTs. REFs
still owed at the end are dropped as in the other form.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and what it checks
   * - ``top_loss_repeat``, ``top_loss_repeat_base``
     - Hot traffic through three rounds of epochs of two REFs that the
       tracker's scrub overruns. Fails if act_allow is not back on every
       bank once the losses stop and fail-safe mode ends.
   * - ``top_seed_room``
     - Hot groups of bank 5 whose RCT lines all lie in the bank's RCT row,
       and hammered ordinary rows of the bank, through epochs that the
       tracker's scrub overruns, and then through a second fail-safe mode
       entered by a cache scrub overrun, so that metadata ACTs to the table
       row seed chains in both. Fails on a flip, a row
       past the slack, a due row left undispatched, fewer than two dispatches
       of the RCT row in fail-safe mode, or a bank not allowed and idle
       within ``CAPACITY`` x ``TABLE_PROGRESS_CYCLES`` of the fail-safe end.
   * - ``top_loss_storm``, ``top_loss_storm_base``
     - A cache scrub overrun out of fail-safe mode, then three rounds, each
       of a pointer loss (default build only), one-REF epochs that the
       tracker's scrub overruns, two bursts of shorter epochs, which in
       fail-safe mode wait for the cache's scrub, and a slot parity flip, under 60% hot traffic in random
       banks, on two seeds. Fails if fail-safe mode does not end within two
       boundaries of the last loss, or if a bank is not allowed, a request
       not out or a row still due in the model within the same drain bound.
   * - ``top_loss_rcc_chain``
     - Hot groups and hammered rows of bank 2 through four bursts of epochs
       of three REFs with REFs 8 cycles apart, the first out of fail-safe mode and the
       other three in it. Fails on a seen-state drop in fail-safe mode more
       than three cycles after the level rose, a cache loss in the mode
       after its entry, fewer than 8 boundaries in the bursts, and on the
       checks of ``top_seed_room``.
   * - ``top_loss_storm_in_ref``, ``top_loss_storm_in_ref_base``
     - The storm test with every burst started inside a REF, on four seeds
       (two without both), with the same checks. Its loss reports come
       next to ACTs, so it checks the model's order of an ACT against the
       drop of the seen state. The four seeds took 157 CPU-seconds in the
       second simulator and the two of the build without both 61
       (``make test TESTS='top_loss_'``, ``BUILD/NAME/seconds``).

The scheduler's worst case
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and what it checks
   * - ``top_sched_late``
     - The scheduler in its late mode, with 30% hot traffic in every bank
       and 16 REFs per epoch. The block is enabled without the cold-boot
       exit, so the quarantine's cold start writes pointer rows in fail-safe
       mode and starts a chain through the table rows of every bank, which
       runs until fail-safe mode ends. ``table_lane_progress`` checks every
       bank and the model every mitigation. Fails also if an injection's ACT
       comes later than the scheduler's bound, if no ACT comes within 512
       cycles of it, if a bank has fewer than four table rows dispatched,
       or on ``ERR_REF_POSTPONE``. On seed 1 the longest count of a bank was
       30,725 cycles against ``TABLE_PROGRESS_CYCLES`` (269,160), and the
       longest injection 1,841 cycles from its valid to its ACT.
   * - ``top_sched_rfm``
     - The case of ``top_sched_late`` with fixed-interval RFMab every 1,000
       cycles to both ranks, each of which the scheduler takes 800 cycles
       after its valid, so an RFM is due on every load of the injection
       port. Fails also if a refresh-row injection waits at ``rhm_prac``
       longer than two holds of the port, if none waits as long as one RFM,
       or if fewer than 20 RFMab are offered. On seed 1 the longest wait at
       ``rhm_prac`` was 803 cycles and the longest count of a bank 40,149
       cycles.

Limitations of the mitigation queue
-----------------------------------

These tests in ``dv/top/rhm_tb_limit_tests.svh`` build cases that the
mitigation specification lists under Limitations. They judge the block by
the specification's rules alone, so they hold for a design that closes the
case in any way.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and what it checks
   * - ``top_lane_wait``
     - ``SWZ_XOR`` 0x0F80 on rank 0 puts the table rows at physical rows
       4,096 to 4,223, so logical row 127 of bank 1 (X) is a table
       neighbour one row from the RCT row and two from the first FPT row.
       T_RH 128 and slack 51 give t_h 13 and t_x 5 for a table row. Eight
       pairs of rows of bank 1 are moved, the two rows of a pair on one
       pointer-cache entry. Three rows in banks 0, 2 and 3, each at
       t_h - 1 in a hot group whose victims the cache does not hold, are
       made due while the scheduler refuses injections and the front end
       holds their RCT lines (time-outs off), so that their refreshes take
       the eight miss entries of rank 0 and the tracker holds four more,
       every injection credit of the rank. X is then brought to t_h, and for
       120,000 cycles requests alternate between the rows of each pair, so
       that each one walks FPT and opens table row 1 or 3 of the bank. Fails when X takes more than slack - 1 ACTs after its due
       before its mitigation takes effect (the device's count and the
       model's late count), on a missing mitigation or a flip, or if fewer
       than ``slack`` metadata ACTs reached the table rows beside X while
       the lines were held. A mitigation that the model does not owe is
       tolerated, because a row that waits takes more than t_h ACTs.
   * - ``top_prac_table_bound``
     - ``top_sched_late`` with a device alert every 1,500 cycles, each
       answered with two RFMab per rank, so that the block's RFMs take its
       injection register ahead of refresh-row injections while the table
       rows of every bank are chained. Fails when a table job has a victim
       with no refresh ACT since its dispatch ``TABLE_JOB_CYCLES`` cycles
       after it, when a due table row is not mitigated within
       3 + 256 + 8 + (k + 1) x ``TABLE_PROGRESS_CYCLES`` of its due, with k
       the table rows of its bank already due, on a row past its slack, if
       the scheduler shows an injection later than its bound, or if fewer
       than 32 table jobs, fewer than 4 alerts or no injection near the
       bound were seen. A refresh ACT counts for every open table job that
       has the victim, so the check takes the earliest time that a job can
       have retired.
   * - ``top_table_job_bound``
     - ``top_prac_table_bound`` without PRAC, the scheduler in its late mode
       as in ``top_sched_late``, with the same bounds and without the
       alert count.
   * - ``top_cache_seeds``
     - Four rows of bank 2 over its FPT rows move, then a reset of the block
       alone and a warm start enter fail-safe mode. Hot traffic (40%) over
       every host group of bank 2, whose lines fill the bank's one RCT row
       in the reduced size, walks and returns of the moved rows and
       hammered rows of the bank run until fail-safe mode ends. Fails on a
       flip, a missing or late mitigation, an assertion, if the RCT row and
       another table row of the bank were not opened in fail-safe mode, or
       if a bank is not allowed and idle within ``CAPACITY`` x
       ``TABLE_PROGRESS_CYCLES`` of the fail-safe end.

On this tree ``top_lane_wait`` fails as ``dv/known_issues.list`` gives: X
took its 51st ACT after its due, and 102 before its mitigation took effect
once the lines were released. ``top_prac_table_bound``
passes on seed 1, with 100 alerts and 397 RFMab, the longest table job
13,706 cycles by the check's measure and the longest due table row 47,218
cycles. ``top_table_job_bound`` passes on seed 1, with the longest table
job 19,931 cycles against ``TABLE_JOB_CYCLES`` (89,720 on the default build)
and no injection more than 1,841 cycles from its valid to its ACT. ``top_cache_seeds``
passes, with at most 21 valid slots in bank 2 against ``CAPACITY`` (41)
and every bank idle 8,931 cycles after the fail-safe end. With the job
bound cut to a quarter, ``top_prac_table_bound`` fails at its first table
job, and with the drain bound cut to 1,000 cycles ``top_cache_seeds``
fails at the fail-safe end.

Tests of the restructured logic
-------------------------------

Three tests drive the logic that was restructured for timing, in ways the
other tests do not. Each runs once on the default build in the second
simulator, in under 2 CPU-minutes.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``top_regs_log_burst``
     - Ten rows per bank hammered two at a time at T_RH 128 fill and
       overflow the hot-row log, while back-to-back ``LOG_POP`` and
       ``LOG_ROW`` reads (an empty log polled too), pops and ``LOG_DROPPED``
       clears in step with the event clusters, partial-strobe writes to
       ``LOG_DROPPED``, ``STAT[0]``, ``IRQ_ENABLE``, ``IRQ_STATUS`` and the
       threshold shadows, and unaligned and read-only accesses go in the
       same APB bursts. A cycle model of the log built from the register
       specification checks every log read, ``PSLVERR`` and ``PREADY``, and
       models of ``IRQ_ENABLE``, the merged shadows, ``irq_o`` and the ACT
       statistic check the rest.
   * - ``top_rcc_both_ranks``
     - Sixteen rows on each of two cache sets per rank, the ranks by turns,
       so that reads and write-backs of both ranks leave in neighbouring
       cycles and responses come back to back and out of rank order (fixed
       10-cycle latency). Checked by the reference model, with every
       dispatch count of the first epoch at most the model's estimate.
   * - ``top_q_cold_restart``
     - Cold starts cut by a reset of the block in the FPT phase and just
       after the RPT phase begins, then a whole one with writes held
       through one to three time-outs and T_RH written while it runs, then
       two migrations. Every pointer line is written with zero data and a
       full mask, no RPT line before every FPT line is acknowledged, each
       held line once per time-out and once more, and all 10,240 lines are
       acknowledged before the start ends.

Register tests of the builds
----------------------------

``top_regs_build`` runs on every build (``top_regs_full``,
``top_regs_noprac``, ``top_regs_noquar``, ``top_regs_base``). After reset it
checks ``HWCFG`` (row and bank widths, and which features are built), reads
the reset values of ``QUAR_CTRL``, ``QUAR_KEY`` and the PRAC registers,
writes legal values to all of them, and expects them back where the feature
is built and the reset values where it is not. Values that break a rule are
refused in every build. With the block then enabled and the test's knobs (no
migrations, no PRAC mechanism), a row is hammered past T_H under traffic with
the alert held high, and no row may move, no RFM may be injected and
``act_stop_o`` must stay low.

``regs_header`` reads ``sw/rhm_regs.h`` and compares its least slack for
the build under test with ``SLACK_MIN`` of ``rhm_cfg_pkg``, and its reset
slack with ``SLACK_DEFAULT``. It runs on the four builds (``regs_header``,
``regs_header_noprac``, ``regs_header_noquar``, ``regs_header_base``) in
both simulators, so a change of the throttle window or of the migration
ACTs fails ``make test`` until the header follows it. The header gives one
macro per build (``RHM_SLACK_MIN`` with both features, then
``RHM_SLACK_MIN_NOPRAC``, ``RHM_SLACK_MIN_NOQUAR`` and
``RHM_SLACK_MIN_BASE``), and software picks it by ``HWCFG``.

Configuration tests
-------------------

These tests in ``dv/top/rhm_tb_config_tests.svh`` program the block in ways
that the tests above leave at their defaults: thresholds written before the
first enable, refused register values, an error in the row-count cache's
ways, the peak ACT rate of the observed stream, and metadata grants to a
table row just before it becomes due. The stream carries at most one ACT per
cycle, because each of the two ranks takes one every two cycles (tRRD_S), so
``top_peak_rate`` offers a request every cycle where ``top_uniform`` runs at
half that rate.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and what it checks
   * - ``top_first_epoch_thr``, ``top_first_epoch_thr_base``
     - After power-up, T_RH 128, 64 REFs per epoch, tREFI 400 and the
       cold-boot exit are written before ``CTRL.ENABLE``, and N_PRO is 255
       so that mitigations come from the due rows. From reset until the
       first enable the active thresholds follow the shadow registers, so
       ``THR_RH_ACTIVE`` and ``THR_ACTIVE`` must read T_RH 128 and t_h 54 in
       the first epoch, read as soon as the enable write completes, and the
       model takes the values at the enable too. Then 300 requests go to one
       row (closed page, tRC 10 cycles). Without the quarantine they all
       fall in the first epoch of 25,600 cycles, and the row must be due at
       its 54th ACT and mitigated before a victim reaches 128. On the
       default build the quarantine's cold start (about 28,000 cycles at
       this tREFI) outlasts the first epoch and holds requests, so there the
       row is hammered in the epoch after the start.
   * - ``regs_swz_range``, ``regs_swz_range_base``, ``regs_swz_range_noprac``,
       ``regs_swz_range_noquar``
     - With the block disabled, ``SWZ_PERM`` of rank 0, word 0 is written
       with 0x03020110 (index 16 at position 0), then every index from
       ``ROW_W`` (13 in the reduced size) to 31 at positions 0, 1, 5, 6, 7,
       8 and 12 of both ranks, on both sides of ``TABLE_IDX_W``. Every such
       write must fail with ``PSLVERR`` and leave the register as it was. A
       legal write then shows that the register takes values at all.
   * - ``top_ecc_rcc_double``
     - Hot groups in four banks (30% of the cycles) keep the row-count cache
       filling and writing its ways, with 16 REFs per epoch. Two REFs before
       a boundary the traffic pauses until the cache is idle, and
       ``RAM_INJECT`` is written with 0x00150004 (``MULTI`` of the cache's
       class, bit 21), so each way takes the double flip at its next write,
       which for most ways is the scrub that clears every set after the
       boundary. Then the hot traffic runs again for at least 20,000 cycles.
       The set of a lost word is unknown to the testbench, so the model
       tolerates mitigations that it does not owe from then on. Fails on any
       assertion, if no local loss is counted within 40,000 cycles of the
       restart, on a global fail-safe entry, and on a missing or late
       mitigation or a flip.
   * - ``top_peak_rate``, ``top_peak_rate_base``, ``top_peak_rate_noprac``,
       ``top_peak_rate_noquar``
     - Uniform random requests over every row outside the table (and
       quarantine) rows of all 8 banks, one offered every cycle, at T_RH 500
       with 64 REFs per epoch at tREFI 2,340. The scheduler issues up to one
       ACT per cycle, alternating ranks, with auto-precharge and tRC of 8
       cycles. The window of 200,000 cycles starts when the block is
       enabled (on the default build, when the quarantine's start ends) and
       crosses one boundary. Fails if the demand rate is below 0.75 ACTs per
       cycle (not the peak rate), or if act_allow is low on 1% or more of
       the cycles of any bank.
   * - ``top_meta_early_grant``
     - T_RH 128, the default slack and T_G 1, so that every group is hot
       and each new row misses in the row-count cache. In each of eight
       banks in turn, misses on rows of new lines, one at a time, bring the
       bank's RCT row (a table row) to one below the count at which the
       model makes it due, t_h - 8 for a table row. Two more misses then
       wait at the metadata port until their bank is free of their demand
       ACTs. The first read is granted while the scheduler holds every
       metadata ACT, and the release and the second grant are placed so
       that the second grant comes 0 to 8 cycles before the ACT that makes
       the row due (a ninth bank, bank 0 again after a boundary, takes
       offset 8). The requests granted before that ACT follow it. Fails if
       the row is not mitigated after its due, if it takes more ACTs after
       its due than the model's slack for it allows before its mitigation
       takes effect (the device's check and the model's late count, and the
       test's own count per offset), or if no ACT followed the due, so that
       the case was not built.

On this tree ``top_meta_early_grant`` passes at every offset. The RCT row
is due at count 46 (t_h 54) and takes 3 ACTs after its due before its
mitigation takes effect, the second read and two more requests to the row
granted up to 8 cycles after the ACT that made it due, before the due query
covers the row. The model allows 17, which is slack - 1 past t_h, and the
row never reaches t_h. With the queue's threshold at t_h the block leaves
the row unmitigated at 46 and the test fails at every offset whose bring-up
succeeds. The other configuration tests fail as
``dv/known_issues.list`` gives, with the figures there.

Running
-------

Each test is a line of ``dv/top/tests.list`` and runs with
``dv/scripts/run_test.sh NAME`` on its seeds, in the simulators that the line
names: ``second`` (the second simulator alone), ``verilator`` or ``both``. A
test that fails stays in the list.

The top-level and unit tests run in the second simulator, which compiles a
testbench with the block in about 10 seconds and then runs it about four
times as fast as the Verilator model (``top_epoch_edge``: 277,000 cycles in
85 seconds in Verilator, about 20 seconds with the compile in the second
simulator). Each seed of the second simulator is given one thread, because
``make -j`` already runs one test per core and the simulator's own threads
then only cost CPU time. A Verilator model of the top takes about 5 CPU-minutes to build
and one of a unit one to three. A subset runs in Verilator too:
``top_uniform`` (default build, seeds 1 and 2), one test of each unit
testbench (``epoch_ref_mix``,
``gct_cold_count``, ``meta_random``, ``mitq_queue``, ``quar_cold_start``,
``rcc_random_mix``, ``rcc_smoke``, ``regs_random``, ``vref_random_r2``) and
the primitive tests. ``make test ALL_SIMS=1`` runs every ``second`` line in
Verilator as well. That run is not part of CI, and line coverage
(``make coverage``) comes from Verilator alone.

Tests with the same top, file list and defines share one Verilator model,
and the plusargs of a line pick the sequence at run time. A line on a reduced
build names the sequence it runs with ``+test=`` (``top_uniform_base`` runs
``top_uniform``), so its log ends with ``PASS top_uniform``. The top-level
testbench inlines every test task into its initial process, which Verilator
turns into one coroutine of several hundred thousand lines. That function
alone took most of an -O2 build (over 25 minutes, and -O1 had not finished
after 15), so the runner compiles the files that hold it at -O0. The code
that runs once at start is compiled at -O0 as well, because the constructor
of the top-level model alone took a minute at -O2. Verilator splits the rest
into files of about 5,000 statements, which are compiled at -O2 with a
precompiled header, all in one make. A function that Verilator cannot split
and that is longer than 20,000 lines puts its file at -O0 as well (an always
block of the quarantine unit testbench becomes one of 125,000 lines). The
-O0 file of the initial process (about 70 CPU-seconds) is then the longest
step of a top-level build. A unit testbench runs for seconds, so its model
is compiled at -O1, which builds faster than -O2 and runs nearly as fast
(see CI time on 2 cores).

The default build in the reduced configuration (``dv/top/rhm_tb_full.f``
with ``RHM_CFG_REDUCED``) is the build that ``make coverage`` measures, so
its model is built with coverage, and every Verilator run of a test on that
build (``top_uniform``, and the ``second`` lines under ``ALL_SIMS=1``) runs
on the same executable. Such a run writes its counts beside its log, and the
runner deletes them, because the coverage figures come from the coverage
run alone. ``dv/scripts/build_model.sh`` builds every Verilator model for
the runner and for the coverage run, under a lock, so a test that finds its
model being built waits for it.

The APB master drives the bus from a process of its own and takes the
accesses of the test tasks through a mailbox. A task that assigned the bus
with nonblocking assignments was inlined at each of its calls in the
initial process (about 2,800 copies), and Verilator gave every copy its own
commit code, which ran at every clock edge. The calling task still waits
for the edge of the setup phase and draws the random ``PWDATA`` of a read and
``PPROT`` itself. The bus is the same cycle by cycle, and the runs in the
second simulator print the same logs as before. The Verilator runs do not:
from an all-zero initial state, ``top_uniform`` seed 1 ends its cold start
at cycle 22,030 instead of 22,015, probably because the calling
task now resumes later in its time step and draws its next random values
after other processes have drawn theirs.

The runner starts every seed of a test at once. The runs in the second
simulator need no Verilator model, so they start before its build. The
runner writes the wall-clock seconds of the build and of the runs, and the
CPU seconds of everything that the test started, to ``BUILD/NAME/seconds``
(for example ``build 103 run 5 cpu 85``).

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the hits
of the test plan's cover points. It runs the tests named in
``dv/coverage/runs.list`` on the Verilator model of the testbench on the
default build (``dv/top/rhm_tb_full.f``, reduced configuration), which is
built with ``--coverage-line`` and ``--coverage-user`` and shared with the
tests on that build (see Running), ``COVERAGE_JOBS`` at a time (``JOBS``
unless given). The list starts with the longest runs. Each run takes the
plusargs and seeds of its test's line in a ``tests.list`` and twice that
line's time-out in CPU seconds, because the counting slows the model. A test
written for a smaller build runs its own sequence on the default build: a
base test then runs with the quarantine present and migrations on (the
testbench's default, so ``top_uniform`` and ``top_uniform_quar`` run the same
sequence there), and with PRAC handling as the test programs it. Logic of a
feature that a test leaves off is covered by the tests that turn it on.

The runs are merged and the RTL files counted, less the exclusions of
``dv/coverage/exclusions.txt``. Each line there names a file, a line range
(``120-134``) or a pattern on the line's text (``/RHM_ASSERT/``), and the
reason. An exclusion that matches no coverage point fails the target, so
the list cannot outlive the code it excludes. The target fails if a run
fails, if lines or branches of all RTL files together are under 90%, or if
a cover point was never hit, and it prints the points that were missed.
Verilator's ``get_coverage()`` returns 0, so the hits are read from the
merged coverage database (``BUILD/coverage/cover_points.txt``), not by the
testbench.

Tests of the coverage run
~~~~~~~~~~~~~~~~~~~~~~~~~

The coverage run takes 29 tests. Each of them hits a line, a branch or a
cover bin of the RTL or the test plan that no other test of the run hits, so
a test that only repeats what the others reach is left out, however long it
is. Eight of them are the tests written for cover bins that no other test
reaches (``top_cov_quar_*``, ``top_cov_clear_parked``, ``top_cov_loss_*``
and ``top_cov_meta_first_cycle``), and two more (``top_q_ptr_errors`` and
``top_cov_ptr_classes``) reach the pointer-loss cause, a loss during fail-safe
and the table initializer's response classes. Tests listed in the known
issues are not taken, because a failed run fails the target.

The list was cut from 29 tests with the coverage data of each run of the CI
run of commit 0a6a7ab. Merged, the 19 runs give the same counts as the 29,
file by file (96.6% of lines, 94.2% of branches, the same 96 of 114 cover
bins), in 4,386 of the 6,360 CPU-seconds. The ten that left
(``top_q_migration``, ``top_dr08_quar``, ``top_ecc_corrected``,
``top_reset_cold_quar``, ``top_prac_burst``, ``top_cov_queue_banks``,
``top_q_dr13``, ``top_prac_fixed``, ``top_prac_alert_2`` and
``top_prac_pro``) added nothing to the others. The figures below were
measured with all 29, so the next CI run is the first to count the 19 on
their own.

Exclusions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - File
     - Lines
     - Reason
   * - every RTL file
     - the lines of the assertion and cover macros
     - assertion-only code, which synthesis does not see; the failure
       branch of an assertion is never taken in a passing run
   * - ``rtl/prim/rhm_ram_ecc.sv``
     - ``row_mask``
     - a constant function that Verilator evaluates at elaboration, so its
       points never run
   * - ``rtl/prim/rhm_ram_1r1w.sv``
     - the ``SYNTHESIS`` guard around the same-address check
     - simulation-only code that makes a same-address read and write return
       X, a case that every caller avoids

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/top/rhm_tb_cover.sv``, which
``rhm_tb`` instantiates. Each bin is one point. They observe the block's
ports and the hot-row log where these show the event, and otherwise a named
signal inside the block:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Covergroup
     - Bins
     - Observed on
   * - ``cg_meta_rsp``
     - each response status (OK, corrected, uncorrectable, poisoned, time-out)
       for each client of the metadata port (row-count cache, walk, copy,
       table initializer), crossed
     - the client response channels of ``rhm_meta`` (``u_dut.crsp_valid``,
       ``crsp_ready``, ``crsp``), because the port does not name the client
   * - ``cg_quar_reset``
     - a block reset in each step of a move: hold, copy read, copy write,
       RPT, FPT, install or release, old RPT
     - the step register of the quarantine engine
       (``u_dut.g_quar.u_quar.state_q``) in the last cycle before the reset
   * - ``cg_backoff``, ``cg_backoff_event``
     - each state of the alert back-off (idle, window, stop), a rising edge
       kept during the window and during the stop, one rank released before
       the other, a reset in the window and in the stop
     - the back-off state of ``rhm_prac`` (``alert_state_q``,
       ``alert_pending_q``, ``alert_stop_q``)
   * - ``cg_queue``
     - every bank's mitigation queue full (five rows) and in overflow, crossed
     - the slot valid flags of ``rhm_mitq`` (``u_dut.u_mitq.u_slots.valid_q``)
   * - ``cg_failsafe``, ``cg_failsafe_exit``
     - fail-safe entered on reset and on each loss report (``LOSS_GCT``,
       ``LOSS_RCC``, ``LOSS_MITQ``, ``LOSS_PTR``), a loss while fail-safe is
       on, and the exit by boundaries and by ``COLD_BOOT``
     - ``rst_ni``, the loss reports (``u_dut.loss_all``) and the epoch state
       (``u_dut.epoch``)
   * - ``cg_boundary``, ``cg_boundary_incs``
     - an epoch boundary in each rank with increments merged into a miss of
       the row-count cache, in self-refresh and in fail-safe mode
     - the epoch state, and the miss entries of each rank's cache
       (``active``, ``incs_q`` of ``u_dut.u_rcc.g_rank[r].u_rank.u_miss``)
   * - ``cg_clear``
     - a Bloom filter clear with a request parked behind a walk or a hold,
       with none, and with a host request offered
     - the clear handshake between ``rhm_quar`` and ``rhm_remap`` and the
       park flags (``u_dut.g_quar.u_remap.u_park.valid_q``)
   * - ``cg_obs``, ``cg_act``
     - every observed command kind that the scheduler model issues (it
       issues no PREab, and the block injects no RFMsb), and ACTs of each
       source
     - the observed stream
   * - ``cg_ports``
     - refresh-row and RFMab injections, an injection and a request held by
       the scheduler, a request leaving with ``error`` and one translated
       into the quarantine, ``act_allow_o`` low, ``act_stop_o`` high,
       ``irq_o``, a request offered, a metadata response taken and an alert
       high in the first cycle after reset (the quarantine keeps
       ``req_ready_o`` low until its start ends)
     - the ports
   * - ``cg_log``
     - a victim-refresh, a proactive and a quarantine mitigation in the
       hot-row log
     - the hot-row log stream

The names inside the block are those of the RTL, so a rename there must be
made here as well. The testbench fails to build if one is gone.

Measured coverage
~~~~~~~~~~~~~~~~~

These figures come from the ``make coverage`` step of the ``.ci/run`` on a
clean clone of commit d578fdc (6 cores). All 29 runs of
``dv/coverage/runs.list`` passed.

.. list-table::
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - all RTL files
     - 96.9% (5254/5420)
     - 93.6% (3730/3984)

All 114 cover bins were hit. The bins that no run reached in the round
before have their tests in the list: power-down at 10% traffic and an epoch
ended while rank 0 is in self-refresh (``top_refresh_modes_quar``), a reset
inside a PRAC alert window (``top_prac_reset``), resets at the copy write
and at the new and old RPT entries (``top_cov_quar_*``), a filter clear with
a request parked (``top_cov_clear_parked``), a metadata response in the
first cycle after reset (``top_cov_meta_first_cycle``), the fail-safe
causes (``top_cov_loss_gct``, ``top_cov_loss_rcc``, ``top_cov_loss_mitq``
and ``top_q_ptr_errors``) and the table initializer's response classes
(``top_cov_ptr_classes``). The per-file figures are printed by the step,
least covered lines first.

Once the APB master had its own process and the model was shared with
``top_uniform``, ``make coverage`` was run again on commit c0a307a, on a
machine loaded by other work. All 29 runs passed, lines reached 97.5%
(4781/4906) and branches 94.7% (3405/3595), and all 114 cover bins were
hit.

Continuous integration
----------------------

``make ci`` is what ``.ci/run`` calls once it has installed the packages that
the flow uses. It runs the coverage, lint, elaboration, the tests, the
mutants and the proofs in one job pool of ``JOBS`` jobs (the core count
unless given), and then prints the proofs' results, the coverage figures,
the mutant count and the test summary, whose closing line ends the log. The
coverage run starts first, because its model build (about 8 minutes) and its
runs are the longest path.

.. list-table::
   :header-rows: 1

   * - Step
     - What runs
   * - ``make lint``, ``make elab``
     - Verilator ``-Wall`` and slang on the four shipped builds and on the
       layout's size (``syn/pnr/rhm_top.f``), and the elaboration check on the same builds (a read that can pass the end
       of an array fails it)
   * - Tests
     - every line of every ``tests.list`` on its seeds, in the simulators it
       names: the second simulator for the unit and top-level tests, and
       Verilator as well for the subset above and the primitive tests
   * - Mutants
     - each row of ``dv/mutants/mutants.tsv`` on a copy of ``rtl/``, against
       its test, once that test has passed on the unchanged tree; the mutant
       builds share the tests' compiler cache. The table holds 35 rows. A
       row that its test does not kill and that has an eqy job beside the
       table (m019, m040) must be proved equivalent by it instead, and m006
       and m036 are waived
   * - Coverage
     - ``make coverage`` (see Coverage above); its status is kept and fails
       ``make ci`` at the end
   * - Proofs
     - every ``dv/formal/*.sby`` (see Formal proofs below)
   * - Summaries
     - the proofs, the coverage figures, the mutant count, the known failures
       of ``dv/known_issues.list`` and the pass and fail count

CI does not run the ``second`` lines in Verilator (``ALL_SIMS=1``),
``make model``, ``make synth`` or ``make pnr``. A proof or a cover point that
``dv/known_issues.list`` names is reported as known and does not fail CI, as
a listed test does not.

Make starts the longest tests first: ``top_uniform``, the one test with
Verilator runs of the top level, then the other tests with a Verilator
build, the other top-level tests and the unit tests. The top-level model is
built once, by the coverage run or by ``top_uniform``, whichever asks first,
and the other waits for it. It is the critical path, so it is compiled with
``JOBS`` jobs of its own, outside the pool, while a unit model takes its
compile jobs from the pool. To keep
``build`` small, every model is kept as its executable alone, a log over
20 MB is cut to its first 10 MB and its last MB (a mutant's run wrote
160 MB), and a mutant's folder keeps its logs, and its copy of ``rtl/`` only
when the row was not killed. Most of the rest is the compiler cache (about
450 MB after a run).

A Verilator run is limited by the line's time-out in CPU seconds, and by
three times that in wall-clock seconds, because on a machine loaded by other
work a ``top_uniform`` seed of 85 CPU-seconds took over 600 seconds.

The latest ``.ci/run`` on 8 cores, on a clean clone of commit d0dd49d (the
tree that landed, less document updates), beside a layout run on 3 cores,
took 46 minutes, with 287 CPU-minutes of user and 10 of system time: 272
tests passed, 8 known failures failed as listed, all six proof targets
passed (the tracker proof in 507 seconds and the queue proof in 385), 29
mutants were killed, m019 and m040 were proved equivalent, 2 were waived
and m001 and m032 left the table because their lines are gone, and the
coverage run hit all 114 cover points. The 2-core figures are in the
README's known issues.

The earlier record follows. ``.ci/run`` was run on a clean clone of the tree that landed, on 8 cores,
with no other work on the machine. It took 45 minutes (2,705 wall-clock
seconds, about 18,700 CPU-seconds) and passed: 227 tests passed, 0 failed
and 3 known failures, all five proofs were proved, 28 mutants were killed
and 2 waived, and the coverage run hit every cover point. On 2 cores the
same work would take about 160 minutes, past the 120-minute limit. The
longest runs were ``top_uniform`` (662 seconds for both simulators and
seeds) and, in the coverage run, ``top_q_ptr_errors`` and
``top_cov_ptr_classes`` (about 715 seconds each). The round's previous run,
on commit 0a6a7ab, took 81 minutes and 31,100 CPU-seconds.

The run was longer than the half-hour aim, and on 2 cores it would have
passed the 120-minute limit. A profile of ``top_q_migration`` in Verilator
showed where the time went: a fifth in the tracker checker of
``dv/formal/rhm_tracker_sva.sv``, a third in the commits of the APB
master's nonblocking assignments (the APB task is inlined at each of its
calls in the initial process, and each copy adds its own commit code to
every clock edge), and most of the rest in the GCT, the queue and the
row-count cache. The checker kept the rows it had checked in a static list
that was never emptied and went through it every cycle, so in the second
simulator it took three quarters of ``top_prac_burst`` (111 CPU-seconds
against 27 without it). It now keeps the changed rows per bank and clears
them once checked. The second simulator also started a thread per core for
every seed, which cost ``top_q_migration`` 414 CPU-seconds against 327 on
one thread. Both are fixed, and the coverage run dropped the ten tests that
added no coverage (see Tests of the coverage run).

These CPU-seconds were measured with ``make test TESTS=... JOBS=2`` on the
same machine while other work loaded it, against those of the CI run above:

.. list-table::
   :header-rows: 1

   * - Test
     - CI run
     - Now
   * - ``top_q_reset_warm_noprac``
     - 1,003
     - 137
   * - ``top_ecc_local_loss``
     - 800
     - 250
   * - ``top_cov_quar_install``
     - 603
     - 100
   * - ``top_q_dr12_noprac``
     - 558
     - 255
   * - ``top_q_dr12``
     - 527
     - 319
   * - ``top_q_migration_noprac``
     - 420
     - 94
   * - ``top_q_reset_cold``
     - 404
     - 107
   * - ``top_dr08_quar``
     - 338
     - 141
   * - ``top_q_half_double``
     - 335
     - 61
   * - ``top_dr09_quar``
     - 322
     - 103
   * - ``top_qp_fixed_drain``
     - 320
     - 67
   * - ``top_reset_warm_quar``
     - 301
     - 129
   * - ``top_dr08``
     - 294
     - 102
   * - ``top_uniform_base``
     - 287
     - 37
   * - ``top_dr08_rcc``
     - 283
     - 107
   * - ``top_cov_quar_hold``
     - 282
     - 58
   * - ``top_uniform_quar_noprac``
     - 267
     - 44
   * - ``top_dr09``
     - 261
     - 73
   * - these 18 tests
     - 7,605
     - 2,184

All 18 passed.

In Verilator the same fix took ``top_q_migration`` from 445 to 310
CPU-seconds. From these samples ``make ci`` should take about 14,800
CPU-seconds instead of 31,100: the top-level tests in the second simulator
about 5,500 (these 18 took 29% of their time before, and they were two
fifths of the 18,700 CPU-seconds of those tests), ``top_uniform`` with its
Verilator build about 1,500, the unit tests about 1,800, the coverage run
about 4,000 (its build about 900, and its 19 runs 70% of 4,386), the
mutants about 400 (m012 and m032 now run against short tests of the second
simulator that kill them, instead of rebuilding a unit model), the proofs 1,330 (the proof of no lost write runs to its
limit) and lint and elaboration the rest. On 8 cores that is about 32
minutes, the coverage build and its longest run being the longest path at
about 15. On 2 cores it is about 125 minutes, still a little over the limit. These
are estimates from samples, not a run of ``make ci``. A later ``make ci``,
on an idle machine of 8 cores, took 28 minutes and 178 CPU-minutes of user
time (about 10,700 CPU-seconds).

CI time on 2 cores
~~~~~~~~~~~~~~~~~~

CI must also land from a machine of 2 cores, where a run past 120 minutes
does not land, and the tests still to come need room, so we keep ``make ci``
under 75 minutes there. These changes cut the Verilator share without
changing a test, a seed, a proof, a mutant or the coverage run's tests:

* The APB master drives the bus from its own process (see Running).
* The top-level model is built once, with coverage, and ``top_uniform``
  runs its Verilator seeds on it.
* The unit models are compiled at -O1.
* The coverage run starts its two longest runs first.

The CPU-seconds (user and system time) below were measured with
``/usr/bin/time`` on commit c0a307a, and on 8b0a417 before the changes,
while other work loaded the machine of 8 cores to a load average of 20 to
35. Wall-clock times meant nothing there.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Job
     - Before
     - After
   * - Verilator build of the top-level model for ``top_uniform``
     - 446
     - none, it runs on the coverage model
   * - Verilator build of the coverage model
     - 521
     - 419
   * - ``top_uniform`` in Verilator, seeds 1 and 2
     - 296
     - 97
   * - ``top_uniform`` in both simulators, with the model build
     - 780
     - 128
   * - ``top_uniform_quar``, one run of the coverage run
     - 169
     - 50
   * - The 29 runs of the coverage run
     - about 4,400
     - 1,292
   * - Verilator build of the row-count cache bench
     - 63
     - 55
   * - Verilator build of the quarantine bench
     - 72
     - 69

The builds were measured without the compiler cache. The build for
``top_uniform`` before is its test's CPU time less its four runs. The
coverage runs before are taken as 3.4 times the runs after, the ratio of
``top_uniform_quar`` (and 3.3 for ``top_uniform`` from an all-zero initial
state) on the coverage models of the two commits. A seed of the row-count
cache bench ran in 5 CPU-seconds at -O1 against 4 at -O2. Because the
Verilator runs changed (see Running), the coverage figures were measured
again (see Measured coverage).

The last ``make ci`` before these changes took about 10,700 CPU-seconds of
user time (see above). Less the savings above (about 550 for the builds,
200 for the Verilator runs of ``top_uniform``, 3,100 for the coverage runs
and 150 for the 28 unit models at -O1), ``make ci`` should take about 6,700
CPU-seconds of user time, or 56 minutes on 2 cores and 14 on 8 if the cores are kept
busy. On 2 cores the coverage run (its build and then its runs, two at a
time, about 1,700 CPU-seconds) has two processes beside the job pool's
other slot and ends after about 25 minutes, well before the pool. The
critical path then adds only the minutes of the last tests, so we expect
about 60 minutes on 2 cores. On 8 cores the coverage build and its longest
run are the longest path, at about 10 minutes of the 15 to 20 that we
expect. These are estimates from CPU time on a loaded machine, not a run of
``make ci``.

``.ci/run`` on a clean clone of commit 38a60fe, on 8 cores with nothing else
running, passed in 15 minutes 2 seconds and 7,105 CPU-seconds (6,810 user,
295 system): 232 tests passed and 2 known failures, 5 proofs proved, 28
mutants killed and 2 waived, 97.5% of lines and 94.8% of branches, and all
114 cover points. At full use of 2 cores that CPU time is at least 60
minutes. The time on 2 cores was not measured.

What is left to cut is the second simulator, which runs most tests. Each of
its runs keeps two threads busy although it is given one, and a run held to
one core took a quarter less CPU time. The -O0 compile of the testbench's
initial process is still the longest step of the top-level build.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every ``.sby`` file under ``dv/formal``,
``JOBS`` at a time, each in its own folder ``BUILD/formal/NAME``. A proof
passes only when sby ends with status PASS. A failure, an error, an
undecided result, a time-out (15 minutes unless ``FORMAL_TIMEOUT`` says
otherwise) or a missing status fails the target, and the summary lists every
proof with its wall-clock time. A cover run (``mode cover``) also fails when
it leaves a cover statement unreached or has none, so a cover that the depth
no longer reaches fails CI. A new proof needs only its ``.sby`` file, its
harness and a file list beside them.

The tracker and queue proofs run the formal size (``RHM_CFG_FORMAL``): one
rank with one bank of 8 rows, groups of 4 rows, one table group of 4 rows, a
cache of 2 sets of 2 ways with 2 miss entries and 4 write slots. The queue
proofs add ``RHM_CFG_FORMAL_QUEUE`` to it, which narrows counts to 4 bits and
epochs to 2 bits, and leaves each bank 11 slots (5 in the queue and 6 in the
overflow) and the queue 3 job ids (2 for the normal lane and 1 for table
rows). The slots are sized from the throttle window and the metadata
credits, so this size sets the ACT spacing to 6 cycles (one seed in the
window) and the metadata credits to 0. The queue harness sends no ACT and at
most 6 events, so neither the throttle nor a full bank is part of its proofs,
and the narrow fields hold every count and epoch of a trace. The
migration proofs run a size of their own (see Proof of no lost write). A
harness instantiates the units at their ports, drives every input from free
values within the interface rules, keeps a shadow of what the design must
do, and checks it with immediate assertions, because the proof tool takes
nothing else. It resets the design in its first one or two cycles and leaves
every RAM and unreset register at an arbitrary value. The tracker harness
reads no signal inside the units. The queue harness reads the bank's
registered summaries of both lanes with their stale flags
(``u_mitq.summary``, ``u_mitq.stale``, ``u_mitq.table_summary`` and
``u_mitq.table_stale``). The same properties are written as concurrent
assertions in checker modules that the top-level testbench binds into the
design (see Checkers in simulation).

The free choices of the tracker and queue proofs are listed below. An input
of the harness is free in every cycle, within the harness's assumptions.
A value that the harness takes from an input during reset and then holds
stands for a configuration register or a free pick of the proof. Power-up
contents are free in the first cycle and then follow the design.

.. list-table::
   :header-rows: 1

   * - Proof
     - Free in every cycle
     - Taken in reset and held
     - Free at power-up
   * - ``rhm_fv_tracker``
     - ACTs, decrements, boundaries, new thresholds, back-pressure, and the
       responder's choice of answer
     - table base, XOR mask, watched row, first thresholds
     - the responder's RCT line, the GCT's entry and seen RAMs, the event
       FIFOs and every other unreset register
   * - ``rhm_fv_mitq``, ``rhm_fv_mitq_progress``, ``rhm_fv_mitq_cover``
     - events, decrement and job back-pressure, retirements, REFs, boundaries,
       new thresholds and every other input of ``rhm_mitq``
     - watched row, first thresholds
     - the slot fields RAM and every other unreset register

The scripts map memories to registers and simplify the design before
SymbiYosys adds its own steps. Both passes keep don't-care values
(``memory_map -keepdc``, ``opt -keepdc -fast``), because a plain
``opt -fast`` treats an undefined power-up value as a don't-care. With it
the tracker model had 688 fewer register bits and the queue model 43 fewer.
The bits we looked at (the unused fields of a decrement or of a metadata
response, and the GCT's inverse of the identity permutation) had a constant
next value under the harness, so only their value before the first clock
edge was tied. Every free choice in the table was kept with either pass.
``memory_map -formal`` gives the same registers, but it renames them, so a
counterexample of ``abc`` cannot be replayed and the proof ends in ERROR
without a trace.

We checked the choices by adding to a scratch copy of each harness an
assertion that only a free choice can break: the RCT line, the XOR mask
and a word of the GCT's entry RAM at power-up for the tracker, and a word
of the slot fields RAM at power-up and the watched row for the queue.
Each failed in the third cycle, in a run of depth 4, and the two runs made
with the scripts as they are now (the RCT line and the watched row) gave a
trace.

The proofs are bounded. Each proof's depth counts clock cycles from the
start of reset, and states that no assertion fails in any trace of that many
cycles. The depth is given in the ``.sby`` file and in the table below.
Induction (``abc pdr``) had not converged on the queue proof after 9
minutes at the queue size (frame 11), nor on the migration proof after 8,
so no proof is unbounded. The cover run states no property. It shows that
the queue proof's depth reaches a second dispatch (see Mitigation queue).

.. list-table::
   :header-rows: 1

   * - Proof
     - Units
     - Property
     - Depth
     - Engine
     - Seconds (CPU)
   * - ``rhm_fv_tracker``
     - ``rhm_gct``, ``rhm_rcc``
     - no row's estimate falls below its true count in the epoch, and a row
       that reached t_h in an epoch is reported due in it
     - 19
     - ``abc bmc3``
     - 122 (92)
   * - ``rhm_fv_mitq``
     - ``rhm_mitq``
     - a due row is dispatched once per due event on its own lane, one job
       of each lane per bank, each decrement is its job's own
     - 18
     - ``abc bmc3``
     - 376 (186)
   * - ``rhm_fv_mitq_progress``
     - ``rhm_mitq``
     - a free bank with a due row dispatches within 6 cycles, and a due row
       waits at most 12 free cycles
     - 19
     - ``abc bmc3``
     - 59 (29)
   * - ``rhm_fv_mitq_cover``
     - ``rhm_mitq``
     - (cover) a lane dispatches a due row again after its first job
       retired, also the same row, both reached at step 17
     - 18
     - ``smtbmc yices``
     - 32 (17)
   * - ``rhm_fv_migration``
     - ``rhm_quar``, ``rhm_remap``
     - every request of a row leaves for the location of its latest data,
       every input free (the hold, the copy and the pointer writes of a move)
     - 32
     - ``abc bmc3``
     - 135 (57)
   * - ``rhm_fv_migration_release``
     - ``rhm_quar``, ``rhm_remap``
     - the same, with the front end always ready (a whole move, its release
       and the first request at the new location)
     - 42
     - ``abc bmc3``
     - 392 (186)

The times are wall-clock seconds, with CPU seconds in parentheses, of one
run of ``make formal JOBS=2`` on a machine of 8 cores that other work held
at a load average of about 52. All six passed in 11 minutes. The CPU times
add up to 567 seconds, which bounds the proofs' CPU time in a CI run, and
the longest proofs take 186 CPU-seconds, well inside the 15-minute limit on
one core. The tracker proof went from depth 17 to 19 with the merge,
because the block is now enabled two cycles later (see Tracker), which keeps
the same cycles after the enable. The migration proofs are described in
Proof of no lost write.

Tracker
~~~~~~~

``rhm_fv_tracker`` connects ``rhm_gct`` to ``rhm_rcc`` as ``rhm_top`` does
and drives both:

* ACTs of any source to any row, at least two cycles apart, from the
  fourth cycle after reset (the block is enabled three cycles after reset,
  once the GCT's two register stages of table neighbors have taken the
  static configuration);
* decrements of exact rows to the GCT and of rows of a hot group to the
  cache, of the current or the previous epoch, with any amount, held stable
  until taken;
* epoch boundaries at any time, with new thresholds from the boundary, t_g
  from 1 and below t_h, and t_h from 2 to 6;
* a table base fixed from reset, aligned to ``TABLE_ROWS`` as the registers
  require, in the second group (row 4 at this size), so that rows 0 to 3 are
  group rows and share the cache's 4 entries;
* the identity row permutation with any XOR mask, fixed from reset. The
  table neighbors (see Exact rows in the tracker specification) are then
  rows 2 and 3 or rows 0 and 1, whichever lie beside the table's physical
  block;
* a metadata responder that holds up to 6 requests, answers any of them in
  any order after any delay, and keeps the RCT line (all 8 rows of the bank
  share one line at this size). A write lands when it is answered and a
  read returns the line as it is then. Initial line contents are arbitrary;
* any back-pressure on both count-event streams and the metadata request.

The harness keeps the true count of one watched row, which the proof picks
freely, and the total of its group without the exact rows (the table rows
and neighbors), whose ACTs the GCT counts on their own. An ACT counts in the epoch of the cycle
in which the GCT counts it, two cycles after it is seen. A decrement takes
``min(amount, count)`` off the true count. A cache decrement is applied
after every ACT seen up to its handshake. A GCT decrement waits in the GCT
for a free cycle, and the tracker specification orders it only after the
ACTs seen up to its handshake, so the true count takes it after the ACTs
seen up to 4 cycles later. Those ACTs come before the job's refresh.

The estimate is read at the units' ports. An exact row's estimate is the
count of its last event. A group becomes hot at its first ``RCC_INIT`` of the
epoch, which sets every row of the group to its value, and each later event
of the row sets its count. A cold group's count is not seen at the ports, so
for a row of a cold group the harness checks that the group total stays
below the t_g in force at its last counted ACT: a group count that falls
behind the true total delays the ``RCC_INIT`` and fails there.

Whenever the tracker has settled (no ACT, decrement or boundary for 4
cycles, no ACT unresolved in either unit, no event or operation waiting
and no metadata request in flight), the proof asserts:

* the watched row's estimate is at or above its true count;
* if the row's true count in the previous epoch reached that epoch's t_h,
  the highest count reported for it in that epoch, before or after the
  boundary, is at or above that t_h. A late report of the cache carries t_h
  for a count that it no longer holds, so across a boundary we check that
  the row was reported due rather than the exact count.

It also asserts that every metadata request goes to the bank's RCT line.
Traces in which either unit reports a loss are left out: a scrub that does
not finish before the next boundary and an overflow of an event FIFO are
covered by the fail-safe mode, which this harness does not model. Each trace
has at most 6 ACTs, 2 decrements and 2 boundaries.

The depth is short against the tracker's latencies. A hot group, its
initializing write and a few increments settle within it, and so does a
boundary (which must wait for the GCT's scrub from reset) followed by a
check of the previous epoch. The proof was not shown to reach a late report
of the cache, an eviction, a write-back or a decrement merged into a miss,
and a fault in the late report passes (see the table below).

Left out: fail-safe mode and the careful case, array and RCT line errors
and timed-out responses, more than one rank or bank, permutations other
than the identity, and counts near 255.
At this size ``EVT_FIFO_WATERMARK`` underflows (16 entries against a reserve
of 17), so ``fifo_hold_o`` never rises and decrements are never refused.
The proof does not depend on it, but the formal size cannot check the
hold.

Mitigation queue
~~~~~~~~~~~~~~~~

``rhm_fv_mitq`` and ``rhm_fv_mitq_progress`` share one harness, in which the
environment plays the tracker of the one bank. It keeps a count of every row
in the current and the previous epoch and sends count events on both sources
(the exact rows on the tracker's source, rows 0 and 1 on the cache source).
Rows 4 to 7 are table rows and rows 2 and 3 table neighbors, so all three
slot classes can be sent. Events are sent each after a counted ACT or as a
plain report of the count, and late reports of the epoch just ended before
the row's first event of the new epoch. Each event is held until taken. A
decrement lowers the count when it is taken. A decrement of the current
epoch is acknowledged on the next event of its source that is not a late
report, or on an event that carries only acknowledgements, and a boundary
drops the acknowledgements still owed. Events that only acknowledge are not
counted against the trace's events, and in the progress proof an owed one is
sent as soon as its source's register is free. A job of either lane retires
through ``vref_done`` at any time after its decrement has been taken, once
no event made before that decrement is still on its way to the queue, one
job a cycle. The environment keeps the rule under which the queue's
reduction is exact (see Reduction against jobs in flight in the mitigation
specification): an event made after the decrement of a job in flight stays
below that job's count and below t_h. REFs come at any time, so proactive
dispatches happen. t_h, slack and n_pro range from 1 to 3, and each trace
has at most 6 events and one boundary.

The shadow owes a row one dispatch when the queue takes a due event of it,
reduced by the job in flight when the event's count does not yet reflect
that job's decrement. A dispatch of the row settles everything taken
before it, whatever the epoch, because the refresh follows it. Events taken
in the two cycles before a dispatch may still be reduced by it. The latest
of them in the job's epoch, reduced by the job's count, decides whether the
row stays owed. A due event of another epoch may be dispatched again if it
was taken in those two cycles, and must be if it was taken in the cycle of
the dispatch, because it reaches the slot after the removal. For example,
with t_h at 1 a row is dispatched with count 1 while a late report of count
2 of the same epoch is on its way. The report is reduced to 1, the row stays
owed, and it is dispatched again once the job has retired, even if a report
of the new epoch below t_h follows. The assertions are:

* a dispatch that is not proactive names a row owed a dispatch, in the
  cycle of the dispatch or the two before it, because the dispatch is chosen
  from a summary up to two cycles old (checked for one watched row, which
  the proof picks freely);
* the bank's summary shows the watched row as due, and not stale, only while
  the row is owed a dispatch or was up to four cycles before (an event takes
  four cycles to reach the summary);
* the table lane's summary obeys the same rule;
* a bank never has two jobs of one lane in flight, and at most one job is
  dispatched in a cycle;
* table rows are dispatched only on the table lane, and other rows only on
  the normal lane;
* each decrement carries the row, epoch and count of the job of its row's
  lane, on the GCT exactly for exact rows;
* no job goes to the quarantine hook and no loss is reported;
* (progress proof) a bank that holds a due row dispatches within 6 cycles
  in which it has no job in flight, its job and decrement ports are ready
  and no event was taken for 4 cycles, and no due row waits more than 12
  such cycles in all.

The queue proof takes jobs of both lanes and decrements at once, which
leaves the event timing free and keeps it fast enough. The progress proof
leaves every port free. The queue grew with the merged design, so both
files raise ``read_slang``'s unroll limit to 65,536.

``rhm_fv_mitq_cover`` runs the same harness in cover mode with ``smtbmc
yices``. One cover statement asks for a lane that dispatches a due row,
retires that job and then dispatches a due row again, and the other asks for
the same with one row both times. Both are reached at step 17, so the queue
proof runs to depth 18, the least depth at which it sees the second
dispatch. In the trace of the second cover, t_h is 1 and row 0 is due with
count 1 at step 3. An event of count 2 is taken at step 9, two cycles before
the row is dispatched with count 1 at step 11. The event is reduced to 1 and
stays due, the job retires at step 12, and the row is dispatched again at
step 17.

Left out: more than one bank (dispatch order between banks and groups), the
throttle (``act_allow_o``), the due query, slot parity errors, fail-safe
mode and the quarantine hook. The first dispatch of a trace comes 8 cycles
after its event is taken, and the next dispatch of the lane, after the first
job's retirement, at step 17 at the earliest. The queue proof therefore
covers one job from its dispatch to its retirement and the dispatch after
it, on either lane, but not a third dispatch of a lane or a second
retirement. The queue proof checks that nothing is dispatched or shown due
beyond what is owed. A due row that is lost is the progress proof's to find,
and that proof ends at step 19, before a loss after the first retirement
could show.

The steps of the queue proof grow quickly. ``abc bmc3`` finished steps 15, 16
and 17 after 52, 103 and 672 seconds of wall-clock time, at a load average of
about 60 on the 8 cores. At a similar load, step 13 took 157 seconds
at the formal size alone (41 slots a bank, 8-bit counts and epochs, 12 job
ids) and 5 seconds at the queue size, which is why the queue proofs run the
smaller size.

Faults the proofs catch
~~~~~~~~~~~~~~~~~~~~~~~

Each fault below was applied to a scratch copy of ``rtl/`` (never to the
product), and its proof was run at the depth of the table above, except the
tracker, which was run at depth 15 unless the row says 17, and the queue
proof, which was run at depth 15 at the formal size. The last four rows were
run at depth 18 at the queue size, and each of them also passed the queue
proof at depth 15 at the formal size:

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Result
   * - ``rhm_gct_rank``: a group turns hot only when its count passes t_g
       (``>`` for ``>=``)
     - ``rhm_fv_tracker``
     - fails at step 10: a cold group's total reached t_g
   * - ``rhm_rcc_rank``: an increment adds nothing in S2
     - ``rhm_fv_tracker``
     - fails at step 14: a hot row's estimate below its true count
   * - ``rhm_gct_rank``: a table row's event reports one less than its
       count, with the estimate check taken out of the harness copy
     - ``rhm_fv_tracker``
     - passes at depth 15, and fails at step 15 at depth 17: a row that
       reached t_h in the epoch before was not reported due
   * - ``rhm_rcc_rank``: a late report carries t_h - 1
     - ``rhm_fv_tracker``
     - passes at depth 15 (not run at 17): no trace leaves an increment in
       a miss entry across a boundary
   * - ``rhm_mitq_update``: an event is due one count early
     - ``rhm_fv_mitq``
     - fails at step 9: the summary shows a row that is not owed
   * - the same, with the summary check taken out of the harness copy
     - ``rhm_fv_mitq``
     - fails at step 11: a dispatch of a row that is not owed
   * - ``rhm_mitq_dispatch``: a decrement's amount is 0
     - ``rhm_fv_mitq``
     - fails at step 11: a decrement that is not its job's
   * - ``rhm_mitq_dispatch``: only a stale bank can dispatch
     - ``rhm_fv_mitq_progress``
     - fails at step 14: the progress bound
   * - ``rhm_gct_rank``: an ACT to a table neighbor adds nothing (merged
       design, depth 19)
     - ``rhm_fv_tracker``
     - fails at step 13: a neighbor's estimate below its true count
   * - ``rhm_mitq_dispatch``: a neighbor's decrement goes to the cache
       (class by ``table_row`` rather than ``exact``)
     - ``rhm_fv_mitq``
     - fails at step 11: a decrement that is not its job's
   * - ``rhm_mitq_summary``: the table lane's summary takes every slot
     - ``rhm_fv_mitq``
     - fails at step 11: a row that is not a table row on the table lane
   * - ``rhm_mitq_dispatch``: no bank is ever free for the table lane
     - ``rhm_fv_mitq_progress``
     - fails at step 14: the progress bound
   * - ``rhm_mitq_update``: a removal leaves the dispatched slot valid
     - ``rhm_fv_mitq``
     - fails at step 16: the summary shows the dispatched row as due 5
       cycles after its dispatch, and it is not owed
   * - ``rhm_mitq``: no reduction against the jobs in flight
     - ``rhm_fv_mitq``
     - fails at step 16: a row is dispatched proactively with count 1 one
       cycle after the queue took an event of count 2 of it, with t_h at 2.
       Unreduced, the event keeps the row due, and the summary shows it
   * - ``rhm_mitq_dispatch``: two jobs allowed per bank
     - ``rhm_fv_mitq``
     - fails at step 17: a second job of the normal lane while the first is
       in flight
   * - ``rhm_mitq``: a retirement leaves its job entry valid
     - ``rhm_fv_mitq``
     - passes: the entry left valid reduces the row's later events, which
       loses them rather than dispatching twice. The queue proof does not
       check loss, and the progress proof ends before a lost event could
       wait out its bound

The step is the cycle of the first failing assertion in the counterexample.
The faults that pass mark what the depths leave out. The wait,
quarantine-hook, loss and request-address assertions were not shown to fail
on a fault, nor were the checks added for the table lane's summary, for one
dispatch a cycle and for table rows staying off the normal lane. The faults
of the earlier rows were run before the merge of the table-row lane and the
exact neighbors, and were not run again.

Checkers in simulation
~~~~~~~~~~~~~~~~~~~~~~

``dv/top/rhm_tb_bind.sv`` binds two checkers into the design in every
top-level build. ``rhm_tracker_sva`` (bound into ``rhm_top``) keeps the
true count and estimate of every row in the same way as the tracker proof,
and checks each row that changed since the last check whenever its bank has
settled (concurrent assertion ``TrackerEstimateNotBelowTrue``), and at each
boundary that every row that reached t_h in the epoch before was reported
due (``TrackerPreviousEpochReported``). After an array or RCT line error, or
any loss, it stands down until the second boundary, because the tracker then
covers lost counts at t_h - 1 and the fail-safe mode rather than exactly.
``rhm_mitq_sva`` (bound into ``rhm_mitq``) checks that a dispatch that is
not proactive, on either lane, follows a due event of its row taken since
the row's last dispatch (``MitqDispatchAllowed``), that no bank has more
than ``JOBS_PER_BANK`` normal jobs or ``TABLE_JOBS_PER_BANK`` table jobs
(``MitqJobsPerBank``, counted by id, table ids from ``JOB_SLOTS`` up), that
at most one job is dispatched in a cycle (``MitqOneDispatch``), and that
each decrement matches its job (``MitqDecrementGct`` for exact rows,
``MitqDecrementRcc`` for the others, an exact row being known from the
``exact`` flag of its count events). The tracker checker treats the table
neighbors of each rank, computed from the static swizzle, as exact rows, as
the proof does. The
simulation cannot tell a stale event from a fresh one, so its first check
counts any event at or above its epoch's threshold, which is looser than
the proof.

With the checkers bound, ``make test TESTS='^top_uniform_full$' JOBS=2``
passed in the second simulator and in Verilator (seed 1). Its Verilator run
took 355 CPU-seconds on the loaded machine, inside the line's limit of 900,
and how much of that the checkers add was not measured. The second
simulator also passed ``top_dr05``, ``top_epoch_edge``, ``top_reset_warm``
and ``top_meta_errors`` (seed 1) with the checkers bound. On a scratch copy with the cache increment fault of the
table above, ``top_dr05`` failed ``TrackerPreviousEpochReported`` at the
first boundary after its rows became due. The other top-level tests and the unit
tests were not run with this change. The unit testbenches do not bind the
checkers.

After the checkers were brought to the table-row lane and the exact
neighbors, ``make test TESTS='^(top_uniform_quar|top_dr05|top_dr08_rcc)$'
JOBS=1`` passed all three (seed 1): ``top_dr05`` in 80 s, ``top_dr08_rcc`` in
300 s and ``top_uniform_quar`` in 209 s. Before the change ``top_dr05``
failed ``MitqDecrementGct`` in the second simulator, on the decrements of
table neighbors. ``top_dr08_rcc`` passed although ``dv/known_issues.list``
still lists it. No other test was run with the new checkers, and no fault
was run against them.

Results on the design
---------------------

These results come from the ``.ci/run`` of the tree that landed (see
Continuous integration). Every top-level line of the test list passed but
three known failures, listed in ``dv/known_issues.list`` with their first
failure: ``top_dr11`` and ``top_dr11_quar`` (act_allow low on 13.3% of
cycles after the first boundary, which the quarantine's cold start brings
into the window) and ``top_cov_ptr_loss`` (one RCT-row mitigation after a
second loss in fail-safe mode that the model does not expect). No oracle
violation or device flip was seen in any top-level test.

``top_uniform`` holds act_allow low on 0.000% of cycles on every bank at
0.468 to 0.470 demand ACTs per cycle over 257,000 cycles, in both seeds and
both simulators.
``top_q_hold_stall`` measured a longest closure of ``req_ready_o`` of 835
cycles against its bound of 2,070 (L 259, B 209), with five requests of the
hammered row inside the block when it began. ``top_qp_stop_walk`` saw 594
table walks and 28 copies in its window, with ``act_stop_o`` high on 34
bank-cycles of an open copy burst and in 1,556 cycles with a walk
outstanding.

Testbench of the quarantine
---------------------------

``rhm_quar`` and ``rhm_remap`` have one unit testbench together
(``dv/unit/quar``). It connects the two units to each other and to the real
``rhm_meta`` on ``CLIENT_WALK``, ``CLIENT_COPY`` and ``CLIENT_INIT``, with
``CLIENT_RCC`` idle, and drives everything else from models written from the
quarantine, remap, metadata and interface specifications:

* a front end on the metadata port that keeps the data of every line that is
  touched (a line never written reads a hash of its address), answers out of
  order with random latency, applies byte masks and poison, performs writes
  when it answers, reports one metadata ACT per burst, keeps rules 1 and 2 of
  the metadata port by performing the earlier request-path transfers to a
  row before a metadata access to it, and can make a line read bad
  (uncorrectable, poisoned or withheld past the time-out) until a full-line
  write;
* a host that sends reads and writes with a heavy share to a few hot rows,
  some to the reserved region, and a front end on ``req_o`` that performs
  each translated request later, in order: a write stores a fresh value at
  the translated line, and a read checks that the line holds the row's
  latest value;
* a job source in the place of ``rhm_mitq``, which offers a job only while
  ``job_take_o`` and ``job_ready_o`` are high and fail-safe mode is off and
  sends it to victim refresh otherwise, and a victim-refresh sink that takes
  ``vref_o`` with backpressure;
* REFab commands on the observed stream and epoch boundaries made from their
  count, as ``rhm_epoch`` makes them.

The placement model follows each move on the control ports between the two
units and on the copy client: the hold names the row, the model names its
location P, and a waiting job for P makes it a migration or onward move,
otherwise it must be a return from a draining half. The model keeps the half
states of the engine specification, the slot counter of each half and the
admission test from the REF units, and checks each step against them.

.. list-table:: Checks
   :header-rows: 1

   * - Check
     - How
   * - Data
     - every read performed by the request-path front end finds the row's
       latest write; at the end and after every warm start, every written
       line is at the location the model names
   * - Location and order
     - every request leaves once with its tag, in arrival order per row, at
       the model's location (the model moves a row at the release), with
       nothing of a held row leaving after ``hold_empty_o``; reserved rows
       leave untranslated with ``error``, and other rows leave with ``error``
       only when the test has made their FPT line bad in both copies
   * - Steps of a move
     - copy read after ``hold_empty_o``, copy write of a line after its read,
       RPT[S] after the copy write is acknowledged, FPT after both RPT
       acknowledgements, install after both FPT acknowledgements, hold low in
       the cycle after the install, old RPT cleared after the release, the
       job on ``vref_o`` last; an abandoned move installs the present
       location and writes no pointer
   * - Slots and jobs
     - slots in order from the current half while it is free or in use;
       every taken job leaves ``vref_o`` once, a refused one unchanged except
       for its kind, and a refusal only when the job saw no room, no
       admission or no data at P at some point of its wait
   * - Tables
     - every pointer write matches the model; before the first request after
       a cold start both copies of both tables are empty; after a warm start
       both copies agree, FPT[X] = S exactly when RPT[S] = X, and the row of
       a cut move is at P when no FPT write had been issued and at S when
       both were acknowledged; warm-start RPT repairs only after every FPT
       repair is acknowledged
   * - Latency
     - 1 cycle for every request while both filters are empty and
       ``req_ready_i`` is high
   * - Filter clear
     - ``req_ready_o`` is low in the cycle a clear starts, and only a
       drained half is cleared

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``quar_cold_start``
     - cold start, a request offered from the first cycle after reset,
       empty tables, the 1-cycle latency
   * - ``quar_random``, ``quar_backpressure``, ``quar_meta_late``
     - mixed traffic with migrations, onward moves, drains and clears, with
       slow ports, and with late and lost metadata responses
   * - ``quar_reset_steps``
     - a reset at each of the eight steps of a move and at its end, each
       followed by a warm start
   * - ``quar_ptr_one_bad_*``, ``quar_ptr_both_bad``
     - a walk of a row whose pointer-cache entry another row's move has
       evicted, with its FPT primary bad in each response class, or both
       copies bad
   * - ``quar_full_half``, ``quar_admission``, ``quar_dr06``
     - DR-12, DR-13 and DR-06
   * - ``quar_hammer``
     - one row in every cycle through holds, releases, boundaries and
       clears, the case of ``migration_bloom_clear``,
       ``migration_hold_order`` and ``migration_unhold_same_cycle``
   * - ``migration_pointer_order``, ``migration_onward_reset``,
       ``migration_warm_rpt_mirror``, ``migration_warm_fpt_mirror``,
       ``migration_warm_repair_reset``
     - the model's cases, with pointer writes held inside ``rhm_meta`` by due
       table rows
   * - ``quar_hold_take_back``
     - a request to the moved row in S3 behind a request that the front end
       refuses: the hold takes it back, and the move runs while the front
       end still refuses
   * - ``quar_hold_others_pass``
     - four requests to the held row fill its queue, and requests to other
       rows keep leaving during the move
   * - ``quar_copy_rate``
     - each copy, with the metadata port always ready, ends within 512
       cycles, one front-end latency and 16 cycles of fixed stages
   * - ``quar_warm_fpt_lost``, ``quar_warm_rpt_lost``
     - a warm start that finds a migrated row's FPT line bad in both copies,
       or the RPT line of its slot while the old RPT entry of a cut onward
       move still names the row: the half is lost, and the row's requests
       reach its slot or leave with ``error``
   * - ``quar_warm_slot_lost``, ``quar_warm_slot_lost_late``
     - a warm start that cannot read the RPT line of a migrated row's slot,
       from the reset or only in its second scan, while no other RPT entry
       names the row: the half's filter reads positive, and the row's
       requests walk FPT and reach the slot

The testbench does not inject RAM parity errors (``ram_inject_i`` is 0) or
bad copy lines. Pointer lines bad in the warm start appear only in the four
``quar_warm_*`` tests above, one line bad in both copies in each. It never
sends a response with an unknown tag, because ``rhm_meta``'s own testbench
covers that and a tag picked here could still be in flight inside it.

Proof of no lost write
----------------------

Two SymbiYosys proofs check that every request of a row leaves ``req_o``
addressed to the location that holds the row's latest data while the row is
moved. Their harness (``dv/formal/rhm_fv_migration.sv``)
connects the real ``rhm_quar`` and ``rhm_remap`` to each other as
``rhm_top`` does and drives everything else freely:

* host reads and writes to two home rows X and Y, which the solver picks at
  the start (they may share a pointer-cache entry or an FPT line), in any
  cycle, and a front end that takes ``req_o`` in any cycle (in every cycle
  in the release proof);
* a job from dispatch in the cycle after ``job_take_o``, naming the home of
  X or Y, and a victim-refresh sink that takes ``vref_o`` in any cycle;
* at most one epoch boundary, in any cycle, with no REF on the observed
  stream. A boundary follows a REF of the rank, and two REFs of one rank are
  at least tRFC (over 100 cycles) apart, so no trace of the proofs' depths
  can hold two;
* the copy and walk clients, each answered in order after any delay, from a
  pointer-table memory that starts empty, as a cold start leaves it, and
  applies a write when it is answered.

A request of X carries tag 1 and a request of Y tag 0. The harness keeps the
location of X's latest data. A write of X that leaves ``req_o`` makes its
location X's. A copy burst on the copy client that reads X's location and
then writes another row moves X there, unless a write of X left ``req_o``
after the read began, in which case the copy is stale and a copy write over
X's location destroys X's data. The assertion ``x_at_latest`` checks every
request of X that leaves: its location is the shadow's and ``error`` is
clear. Because X and Y are chosen freely and play symmetric parts, the check
holds for every row.

Size
~~~~

The formal size of the tracker and queue proofs has one bank of eight rows,
which cannot hold a quarantine. A slot's low bits name its bank, so every
bank index must name a bank (``rhm_quar`` checks this when simulation starts),
a pointer line's mirror lies in the other rank, and the drain scans whole
RPT lines, so a half has at least as many rows as a line has entries. In
that size three one-bit bank fields name eight banks of which one exists,
and a half of one row is smaller than a line, so part selects of
``rhm_quar`` run past their vectors and Yosys and slang refuse it. The
proof therefore uses a size of its own, selected by ``RHM_CFG_FORMAL_QUAR``:

.. list-table::
   :header-rows: 1

   * - Item
     - Formal quarantine size
   * - Ranks, banks
     - 2, 8
   * - Rows per bank
     - 16 (4 home rows, 4 slot rows, 8 table rows)
   * - Slot rows per half, slots per half
     - 2, 16
   * - Line
     - 8 bytes, 2 pointer entries
   * - Pointer cache
     - 64 entries

Lines of two entries keep the data paths narrow. They change no rule,
because every pointer access names its entry within the line.

Stand-ins
~~~~~~~~~

The harness replaces five modules whose size or latency would bury the
proof and which the property does not need. Every free choice of a stand-in
comes in on a port that its parent leaves unconnected, and the proof's
script flattens the design, so that these ports become free inputs. The
earlier harness declared these choices as ``(* anyseq *)`` variables, which
the SystemVerilog reader ties to an undefined constant, so its runs never
chose the filter's false positives, the end of a clear or the word of a
colliding read freely.

.. list-table::
   :header-rows: 1

   * - Module
     - Stand-in
     - Reason
   * - ``rhm_remap_filter``
     - the rows installed in each half since its clear, exactly; while a half
       holds a row, any other row may read positive, by a free choice per row
       that is made again at each clear; an empty half reads negative; a clear
       lasts any number of cycles
     - keyed hashes and 64 KiB of RAM
   * - ``rhm_ram_1r1w`` (pointer cache)
     - an array that starts at zero and keeps its words that are not zero,
       two at most (the proof's requests name two rows), with an assertion
       that there is room; a read of the word being written returns any value
     - the start-up clear of 4,096 cycles and 64 words of state
   * - ``rhm_quar_ptr``
     - one request to the primary line of a command, a masked write or a
       read, done in any cycle from the second after its answer (the real
       unit's done comes three or more cycles after its last answer)
     - the mirror's requests and the response stages, which add a cycle or
       two to each of the three pointer commands of a move
   * - ``rhm_quar_copy``
     - one line read and one line written, with the real copy's order and
       done pulses
     - 256 transfers per move
   * - ``rhm_quar_start``
     - a cold start that ends at once with empty tables
     - a cold start writes every pointer line

Proofs
~~~~~~

The shortest trace to a request of X at its slot, which the solver found
with that request as its target, shows the take in cycle 6, the lookup
from cycle 9, the hold from cycle 14, the copy read in cycle 17 and the copy
write in cycle 20, the RPT and FPT writes from cycle 25 to 34, the install
in cycle 35 and the release in cycle 36. The first request of X leaves for
its slot in cycle 41. A trace of 42 cycles therefore holds one whole move
and the first request that follows its release.

The SAT problem of a step grows steeply with the depth, and most of that
growth comes from back-pressure on ``req_o``. With every input free,
``abc bmc3`` took 115 seconds to reach step 31, each step taking about 1.3
times as long as the one before. With the front end always ready it
reached step 41 in 197 seconds. Limiting a trace to four or six host
requests, keeping the metadata port's accepts high, or sending jobs for X
alone did not make it faster. We therefore run two bounded proofs of the
same harness and assertions:

.. list-table::
   :header-rows: 1

   * - Proof
     - Inputs
     - Depth
     - Reaches
   * - ``rhm_fv_migration``
     - every input free
     - 32
     - the hold, the copy, a stale copy and the RPT write and FPT request of
       a move, with requests of X stalled anywhere in ``rhm_remap``
   * - ``rhm_fv_migration_release``
     - ``req_ready_i`` always high (``RHM_FV_FRONT_READY``)
     - 42
     - the install, the release and the first request of X at its slot

Both use the ``abc bmc3`` engine. ``abc pdr`` did not decide the property:
in 8 minutes every assertion timed out in each of its passes. The SMT
engines were slower: on one version of the harness ``smtbmc`` with
Boolector or Bitwuzla took 75 seconds to reach step 20, where ``abc bmc3``
reached step 26 in 15 seconds, and ``yices`` had taken minutes a step past
step 25 on the harness before the pointer-unit stand-in.

We checked that the proofs can fail, each time on a copy of the tree:

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Result
   * - ``rhm_remap``: a request in S1 meets the hold only in the cycle after
       the install (``s1_held`` without its ``hold_q`` term)
     - ``rhm_fv_migration``
     - fails at step 21: once X's copy has been written to its slot, a
       request of X leaves for its home
   * - ``rhm_quar``: the hold falls at the install rather than after it
       (``hold_valid_o`` low in ``Q_INSTALL``)
     - ``rhm_fv_migration_release``
     - fails at step 36: a request of X meets neither the hold nor the new
       translation and leaves for its home

The first fault was also found by ``abc pdr`` in 59 CPU-seconds (at step 22,
on a version of the harness without the pointer-unit stand-in), and it fails
``top_q_migration`` (seed 1) in the second simulator, where the checker
below reports a request that reached its home row in cycle 183,895 after its
row's latest write had gone to a slot. The second fault was not seen to fail
in the earlier proof of depth 48, whose runs never got past step 31. A hold
that falls right after the copy stops the held row's requests from leaving
at all, which a safety property cannot see.

The proofs leave out:

* back-pressure on ``req_o`` after step 31, so a request that waits in S3 or
  the skid register across the install is not checked;
* a second move, returns, onward moves and filter clears, which need more
  than one boundary or more than 42 cycles, and walks other than those of
  the last cycles, once a half holds a row;
* resets and warm starts, bad or late metadata responses, RAM errors,
  repairs and failed copies, which the unit and top-level tests cover;
* jobs at a slot, more than two rows, requests to the reserved region, and
  traces that need more than two pointer entries set at once;
* the mirror copies of the pointer lines, and the response stages and
  rewrites of ``rhm_quar_ptr``, which the quarantine's unit tests cover
  (``quar_ptr_*``);
* ``rhm_meta``, whose rule that no two requests to one line are outstanding
  the port model does not need, because it applies a write when it answers
  it and answers each client in order;
* the copy of a whole row, and the timing of the real start and filter
  clear.

In simulation
~~~~~~~~~~~~~

The same property runs as a concurrent assertion in every top-level test of
the builds with the quarantine. ``dv/top/rhm_tb_bind_quar.sv`` is bound into
``rhm_top``. It numbers the writes of every row and records which version of
which row each location holds, and the engine's copy bursts carry that
record from the row they read to the row they write. A request that leaves
without error must find its row's latest version at its location. Requests
inside the block at a reset are forgotten, a cold start puts every row back
at home, and a reported pointer loss stops the check until the next cold
start. The checker prints its count at the end of a test.

.. list-table:: Runs with the checker (seed 1)
   :header-rows: 1

   * - Test
     - Requests checked
     - Of them at a slot
     - Copy bursts
     - Result
   * - ``top_q_migration`` (20 migrations, 20 returns)
     - 68,825
     - 2,953
     - 80
     - pass
   * - ``top_q_reset_warm`` (6 migrations, 1 onward move, 6 returns, warm
       starts)
     - 49,377
     - 916
     - 32
     - pass
   * - ``top_uniform_full`` (no move in its window), second simulator and
       Verilator
     - 130,502 and 130,437
     - 0
     - 0
     - pass
