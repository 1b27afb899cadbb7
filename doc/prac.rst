rhm_prac: PRAC alerts and RFMs
===============================

``rhm_prac`` keeps DRAM devices with per-row activation counters (PRAC), and
devices without them, supplied with refresh management commands (RFM). It has
four mechanisms, each enabled by a bit of ``PRAC_CTRL``, and they can run
together:

- alert back-off, which answers a PRAC alert from the DIMM;
- rolling per-bank activation counts (RAA), which request an RFM at
  ``RAAIMT`` and stop a bank before it passes ``RAAMMT``;
- proactive RFMs, requested at ``PRO_LEVEL`` and sent when the rank is idle;
- fixed-interval RFMs (TPRAC), one RFMab per rank every ``FIXED_INTERVAL``
  cycles.

Every RFM that the block issues is an RFMab, so it leaves on the injection
port with ``kind = INJ_RFMAB``, and ``bg``, ``ba`` and ``row`` are 0. The
refresh-row injections of ``rhm_vref`` pass through the same output register.
``act_stop_o`` stops ACTs of every source (demand, metadata and injected) on
the banks it names, and ``prac_hold_o`` carries the same vector into
``rhm_mitq``, so ``act_allow_o`` is low on a stopped bank too. Every mode is
off while ``CTRL.ENABLE`` is 0, and with every mode off ``act_stop_o`` stays 0
and the block only passes refresh-row injections through.

The block is built when ``rhm_top`` has ``PRAC_EN`` set (``rtl/rhm_noquar.f``
and the full build). Without it, ``act_stop_o`` is 0, the injection port is
driven by ``rhm_vref`` directly, and the PRAC registers read their reset
values.

Alert back-off
--------------

The alert enters through ``rhm_sync_2ff``. A rising edge of the synchronized
level, while ``ALERT_EN`` is set, starts a back-off and pulses
``STAT_ALERT``. ACTs stay allowed for ``PRAC_WINDOW`` cycles, then
``act_stop_o`` rises on every bank of every rank, because one alert pin serves
both ranks. At the same time the block queues ``n`` RFMab for each rank, where
``n`` is 1, 2 or 4 from ``PRAC_CTRL.RFM_PER_ALERT``. A rank is released
once ``n`` RFMab of that rank have been observed, counting those on the
``obs_i`` port of ``rhm_top`` from three cycles before ``act_stop_o`` rises,
and its banks' stop falls four cycles after the last of them is on that port.
RFMabs that the scheduler issues on its own count too, and the
block then injects only as many as the rank still owes. The back-off ends
when both ranks are released.

With ``PRAC_WINDOW = W``, ``act_stop_o`` is high from the ``W + 4``\ th
rising clock edge after the alert rises at ``alert_i`` (two synchronizer
flops, the edge detector and the stop register). The scheduler may issue
ACTs for ``L_ALLOW`` more cycles, so the last ACT can come ``W + 6`` cycles
after the alert. ``W`` is therefore tABO_ACT in cycles less 6, and the reset
value 102 gives the 180 ns of tABO_ACT at 600 MHz (108 cycles). For example,
with ``W = 20`` and two RFMs per alert, an alert at cycle 0 raises
``act_stop_o`` at cycle 24, four RFMab are injected, and a rank's banks are
released four cycles after its second RFMab is on the ``obs_i`` port of
``rhm_top``.

The block watches the alert only while ``CTRL.ENABLE`` and ``ALERT_EN`` are
both set, and the level seen before that does not count. An alert that is
already high in the first cycle the block watches it, for example when
software enables the block after a reset, is therefore taken as a rising edge.
The device still owes its back-off, and nothing else would serve it. Edges
made while the block was not watching are not counted, so however many there
were, they get one back-off. The rise is then seen one cycle after ``cfg_i``
shows both bits set, and ``act_stop_o`` rises on the ``W + 3``\ th clock edge
after ``cfg_i`` shows them.

A rising edge during a back-off is kept and starts another back-off as soon
as the current one ends. Several edges during one back-off start one further
back-off, and ``STAT_ALERT`` pulses for each of them. The level itself is not
a request, so an alert that is still high after its RFMs causes no further
back-off.

An alert that stays high for ``PRAC_STUCK + 1`` cycles of the synchronized
level is reported once with ``ERR_ALERT_STUCK``, and again only after it has
fallen and risen. The back-off does not wait for it.

Rolling counts
--------------

Each of the ``NUM_BANKS`` banks has a 10-bit rolling count (RAA) that runs
from reset release, whether or not the block is enabled, because the device
keeps counting whatever the block does. Every observed ACT of any source adds
1, saturating at 1023. Every observed REFab, REFsb, RFMab or RFMsb that covers
the bank (any source) subtracts ``RAAIMT``, saturating at 0. Credits are taken
only while ``CTRL.ENABLE`` is set, because only then are ``RAAIMT`` and
``RAAMMT`` known to hold the device's values. While the block is disabled the
counts can therefore only rise, which errs on the safe side, and they rise
little because ``act_allow_o`` holds demand ACTs then.

The stream carries one command per cycle, so a bank takes either one ACT or
one credit in a cycle. The stream is decoded into per-bank ACT and credit
vectors in one register, and all 64 counts are updated in parallel in the
next. A REFab or RFMab thus credits its 32 banks in one cycle, and the bound
below needs no sweep.

While ``RAA_EN`` is set, a bank whose count is at least ``RAAIMT`` requests
an RFM for its rank. A bank whose count is at least the stop level
``RAAMMT - 2`` raises its bit of ``act_stop_o``, and it also requests an RFM
(this matters only when ``RAAMMT - 2 < RAAIMT``). The stop falls when a REF
or RFM brings the count below the stop level.

The margin of 2 comes from the latencies. Let the scheduler issue the ACT
that brings a bank to the stop level in cycle ``c``. It is on the block's
``obs_i`` in ``c + 1``, after the register of ``rhm_top``, and the decode and
count registers put the stop on ``act_stop_o`` from ``c + 3``. The
scheduler may still issue ACTs to the bank until ``c + 2 + L_ALLOW = c + 4``,
and two ACTs to one rank are at least two cycles apart, so at most two more
ACTs reach the bank (at ``c + 2`` and ``c + 4``). The count therefore never
passes ``RAAMMT``, whatever the source of the ACTs, and the block's own
metadata and refresh-row ACTs are stopped at the scheduler like any other.
This needs ``RAAMMT >= 3``. Below that, the stop level is 1, and the count can
reach 3.

After a reset
~~~~~~~~~~~~~

The block cannot know the device's counts after a reset, so every bank starts
unknown, and we take it to be at ``RAAMMT`` plus the ACTs observed since the
reset. That is the most the block let any bank reach before the reset, if
``RAA_EN`` was set. An
unknown bank counts its ACTs as above. While ``RAA_EN`` is set it holds its
bit of ``act_stop_o`` and requests an RFM, and while ``PRO_EN`` is set it asks
for a proactive RFM. Its first credit taken while the block is enabled makes
it known, with the count ``RAAMMT - RAAIMT`` plus its ACTs since the reset,
and from then on it runs as above. For example, with ``RAAIMT = RAAMMT = 16``
and three ACTs to a bank between the reset and the first RFMab of its rank,
the bank's count is 3 after that RFMab.

The cost is one RFMab per rank each time the block is enabled with ``RAA_EN``
after a reset, unless the scheduler's own REFab of the rank is observed
first. From the second
rising clock edge after ``cfg_i`` shows ``ENABLE`` and ``RAA_EN``,
``act_stop_o`` is high on every bank, and the block injects one RFMab to each
rank at once. A rank's banks are released three cycles after its RFMab is on
the ``obs_i`` port of ``rhm_top``, so the stop lasts as long as the
scheduler takes to precharge the rank and issue the RFMab, plus about six
cycles. A bank whose count after the
credit is still at the stop level (only when ``RAAMMT - RAAIMT`` plus its ACTs
since the reset reaches it) stays stopped for further RFMs. A reset does not
change what ``RAA_EN`` off means: the block then stops nothing.

The block cannot stop ACTs that the scheduler issues while the block is in
reset, because it does not see them and ``act_stop_o`` is low, nor ACTs while
it is disabled or within ``2 + L_ALLOW`` cycles of being enabled, because the
stop is not yet up. The device's count can pass ``RAAMMT`` by those ACTs. Only
injected and metadata ACTs that the scheduler accepted before the reset can
arrive then, because ``act_allow_o`` is low in reset and while disabled.

Requests
~~~~~~~~

A rank gets a rolling-count RFM only when no RFM that the block injected for
it is still unobserved. The observed injected RFM is reported to the request
logic in the same cycle as the rank's requests that include its credit, so one
request is served by one RFM.

Proactive RFMs
--------------

While ``PRO_EN`` is set, a bank whose count is at least ``PRO_LEVEL`` asks
for a proactive RFM. It is sent only when the rank is idle and, like a
rolling-count RFM, has no injected RFM unobserved. A rank is idle when it is
not in self-refresh or power-down and either every bank of it is precharged
(from the observed ACT, PRE, PREab, REFab and RFMab) or a REFab or REFsb of the
rank has been observed since its last ACT. A ``PRO_LEVEL`` above ``RAAIMT``
is allowed, but then the rolling-count RFM always comes first. With
``PRO_LEVEL = 0`` every idle rank takes an RFM whenever it has none in
flight.

Fixed interval
--------------

While ``FIXED_EN`` is set, a timer counts ``FIXED_INTERVAL`` cycles, and at
each wrap every rank gets one RFMab, whatever the traffic. The first one is
due ``FIXED_INTERVAL`` cycles after the mode turns on. A wrap that finds the
rank's previous fixed-interval RFM still unsent adds no second one.

Injection port
--------------

The output register takes a new injection when it is empty or its content is
accepted. An RFM has priority over the refresh-row injection of ``rhm_vref``
that waits at ``vref_inj_*``, except when the last injection loaded was an
RFM, so RFMs and refresh-row injections alternate while both wait. Among
RFMs, the ranks take turns, and within a rank the order is alert, fixed
interval, rolling count, proactive. An injection that is in the register
stays there until ``inj_ready_i``, so a waiting RFM never displaces a
refresh-row injection already offered.

Neither source can starve. A refresh-row injection waits for the injection
in the register and at most one RFM (asserted by ``OneRfmAhead``), and each
of them leaves once the scheduler takes it, at the latest when it shows the
RFM or the ACT. Without the turn, RFMs at a short ``FIXED_INTERVAL`` with a
scheduler that takes each late would hold a refresh-row injection for as
long as they keep coming. ``top_sched_rfm`` runs that case, with an interval
of 1,000 cycles and every RFM taken 800 cycles after its valid. An RFM waits
for at most one refresh-row injection, and the injections are bounded by the
credits of ``rhm_vref``. ``rhm_vref`` counts an injection against its
credits from the cycle it loads it, so a refresh-row injection that waits
here is already counted, and the mitigation specification (Bound on a due
table row) counts the wait in the table lane's bound.

The turn can delay an alert's RFMs by one refresh-row injection each, so a
back-off lasts longer by the time the scheduler takes to accept them. The
scheduler must therefore accept a refresh-row injection whose bank is
stopped, which it already must for one injected before the stop (see the
interface specification, ``act_stop_o``). The stops themselves do not depend
on when an RFM comes, so ``RAAMMT`` and the alert's ACT window hold as
before.

All-bank RFMs
-------------

Every RFM of the block is an RFMab, for three reasons. The alert does not
say which bank reached its limit, so a back-off must be answered with RFMab,
and an RFMab that the block sends for a rolling count or a proactive request
also counts towards a back-off that is running. On a PRAC DIMM every bank
mitigates its highest row in each RFMab, so one sent for one bank lowers the
others too. And one RFMab credits all 32 banks of the rank, so it serves
every bank of the rank that asks at once, and the request logic stays per
rank with one RFM in flight. An RFMsb would credit only the bank of that number in each bank
group, so the block would have to pick a bank number per request and keep
one RFM in flight per bank number to serve a request once. The cost shows on
DIMMs without PRAC, where the rolling counts alone are used: a rolling-count
or proactive RFM then blocks the whole rank for tRFMab (see Limitations).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Timing and use
   * - ``cfg_i``, ``prac_cfg_i``
     - static while the block is enabled; the mode bits pass one register,
       and ``RAAIMT``, ``RAAMMT`` and ``PRO_LEVEL`` pass two, because the
       bounds that every bank compares with are formed from the first
   * - ``alert_i``
     - asynchronous level, synchronized inside
   * - ``obs_valid_i``, ``obs_i``
     - the registered observed stream of ``rhm_top``
   * - ``vref_inj_*``
     - refresh-row injections of ``rhm_vref``, valid/ready
   * - ``inj_*``
     - injection port of the block, valid/ready, from a register
   * - ``act_stop_o``, ``prac_hold_o``
     - the same register, one bit per bank, 0 in reset
   * - ``err_o``
     - ``ERR_ALERT_STUCK``, one pulse per stuck alert
   * - ``stat_o``
     - ``STAT_ALERT`` per accepted alert edge, and ``STAT_RFM_ALERT``,
       ``STAT_RFM_FIXED``, ``STAT_RFM_RAA``, ``STAT_RFM_PRO`` per RFM loaded
       into the output register, by reason

Limitations
-----------

- The block never injects RFMsb. On a DIMM without PRAC, a rolling-count or
  proactive RFM blocks the whole rank for tRFMab where an RFMsb would block
  one bank per bank group, and a bank at the stop level stops only its own
  ACTs but waits for an RFM of the whole rank.
- A rolling-count or proactive RFM waits while any RFM of the rank is
  unobserved, including an alert or fixed-interval RFM. Its bank stays
  stopped, if at the stop level, until then.
- The scheduler must be able to issue an injected RFM while refresh-row
  injections that it accepted earlier wait on ``act_stop_o`` (see the
  interface specification).

Verification
------------

The block is tested at the top level by the ``top_prac_*`` and ``top_qp_*``
tests on the default build, and two of them run again on the build without
the quarantine (``rtl/rhm_noquar.f``). Their device model keeps its
own per-row PRAC counts and rolling counts from the observed stream, raises
the alert, and checks that no ACT of any source reaches a bank more than
``W + 6`` cycles after an alert before its RFMab, or at ``RAAMMT``. The
verification document lists which of them pass. Before those tests existed
we ran a throwaway harness (not committed) with a scheduler that issues ACTs
on the ``act_stop_o`` value of two cycles earlier. In it, a single bank
hammered at the peak rate with slow RFMs peaked at exactly ``RAAMMT`` (96),
and random traffic at ``RAAIMT = 8`` and ``RAAMMT = 12`` never passed 12.
