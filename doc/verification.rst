Top-level verification
======================

The top-level testbench puts ``rhm_top`` between behavioral models of the
parts it talks to: a scheduler that issues DDR5 commands and reports them on
the observed stream, a controller front end on the metadata port, a host that
sends requests, and a device whose disturbance and rolling refresh are played
by the reference model's oracle. Everything is written from the interface
specification and the reference model's API. The one signal taken from
inside ``rhm_top`` is the hot-row log stream (``log_valid``, ``log_evt``),
which software can also read through the log registers. Expected values come
from the reference model (tracker, due rows, oracle) or from the testbench's
own bookkeeping (request order, handshakes, reset rules), never from the
design.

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
   * - ``dv/top/rhm_tb_tests.svh``
     - The test sequences, one of which ``+test=NAME`` selects at run time,
       so that every top-level test runs on one compiled model
   * - ``dv/top/rhm_tb_sched.sv``
     - Scheduler model
   * - ``dv/top/rhm_tb_meta.sv``
     - Front-end model on the metadata port
   * - ``dv/top/rhm_tb_device.sv``
     - Device side: feeds the reference model, checks the throttle rules and
       matches refresh ACTs to the dispatches in the hot-row log
   * - ``dv/top/rhm_tb_host.sv``, ``dv/top/rhm_tb_reqsb.sv``
     - Host request generator and request-path scoreboard
   * - ``dv/top/rhm_tb_apb.sv``, ``dv/top/rhm_tb_regs_pkg.sv``
     - APB4 master and the register addresses it uses
   * - ``dv/top/rhm_tb_pkg.sv``
     - Knobs, DDR5 timings, shared queues and statistics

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
and an RFM injection waits for its banks to close.

The front end accepts metadata requests with random backpressure, asks the
scheduler for a metadata ACT of the line's row (one for a whole row burst),
and answers at least 4 cycles after that ACT, after a random latency, in
random order. It stores line data with byte masks and the poison bit, and it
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
     - Request output
   * - Metadata requests only to the reserved region, never two to one line,
       no tag reused while outstanding, nothing issued after a reset before
       ``meta_idle_i`` was high
     - Metadata request port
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

.. list-table::
   :header-rows: 1
   :widths: 18 52 18 12

   * - Test
     - Stimulus and what it checks
     - Measures
     - Review finding
   * - ``top_uniform``
     - Uniform random requests at the peak rate of one ACT every two cycles,
       at T_RH 500, with 64 REFs per epoch so that a group receives about
       136 ACTs per epoch as in the full size. tRC is shortened to 10 cycles
       because 8 banks could not carry the peak rate otherwise. 1% of the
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
       random power-down, under hot traffic and an attack.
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

Running
-------

Each test is a line of ``dv/top/tests.list`` and runs with
``dv/scripts/run_test.sh NAME``, which builds it in Verilator and runs it on
its seeds, and on the second simulator where the line says so. A test that
fails stays in the list.

Results on the design
---------------------

These results come from Verilator, seed 1 (``top_uniform`` seeds 1 and 2,
also in the second simulator), on the build without quarantine and PRAC
(``rtl/rhm_base.f``). Failing tests are listed in ``dv/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Result
     - Figures and failure
   * - ``top_uniform``
     - passes
     - act_allow low on 0.000% of cycles on every bank, at 0.470 demand
       ACTs per cycle over 279,000 cycles
   * - ``top_epoch_edge``, ``top_half_double_r1``, ``top_half_double_r2``,
       ``top_many_sided``, ``top_wave``, ``top_thresholds``,
       ``top_refresh_modes``, ``top_fgr``, ``top_dr03``, ``top_dr05``,
       ``top_dr10``
     - pass
     -
   * - ``top_meta_errors``
     - fails
     - The row-count cache's metadata traffic stops before every fault class
       is injected (no RCT read takes class 5), because a table row stays due
       while the jobs dispatched for it never retire.
   * - ``top_reset_warm``, ``top_dr09``
     - fail
     - Rows that the fail-safe chains bring to T_H shortly before a boundary
       are never mitigated (2 and 28 rows), because the row-count cache drops
       increments of the old epoch at the boundary.
   * - ``top_reset_cold``
     - fails
     - 96 rows of one bank that the fail-safe chain after the cold reset
       makes due are never mitigated. It passes with this testbench on the
       RTL before the latest timing changes.
   * - ``top_dr08``
     - fails
     - 22 rows due in the epochs after the last reset of the block alone are
       never mitigated.
   * - ``top_dr11``
     - fails
     - Uniform traffic runs at 0.842 demand ACTs per cycle with act_allow
       never low, but traffic that hits in the row-count cache reaches only
       0.596, with act_allow low on 36.7% of cycles on the worst bank.

Planned tests
-------------

The quarantine with remap and PRAC handling are not built yet. When they
are, these cases of the plan's reviews become top-level tests:

- a reset between the pointer-table writes of an onward move, and between
  the two FPT copies, followed by a warm start (review case R2-2, traces in
  ``dv/tests/cases/migration_*.txt``);
- a read accepted in the cycle a Bloom filter clear starts, behind a write to
  the same row in the pointer-cache stages (R2-5, ``migration_bloom_clear``);
- victim-refresh and metadata ACTs to a bank at RAAMMT and during alert
  back-off, which ``act_stop_o`` must stop, and an RFM that arrives while a
  row burst is open (R2-3);
- write hammering of a row under migration while its bank is throttled
  (DR-06), full halves (DR-12) and admission control (DR-13).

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
       leave untranslated with ``error``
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
     - a reset at each of the nine steps of a move, each followed by a warm
       start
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

The testbench does not inject RAM parity errors (``ram_inject_i`` is 0),
bad copy lines or pointer lines bad in the warm start, and it never sends a
response with an unknown tag, because ``rhm_meta``'s own testbench covers
that and a tag picked here could still be in flight inside it.
