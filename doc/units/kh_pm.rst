kh_pm
=====

kh_pm requests the clock of every gated unit, runs the quiesce handshake and the
drain that comes before a controller reset or an FLR, and keeps the microsecond
time base. It runs on the free clock and is one module, ``rtl/pm/kh_pm.sv``.

Clock enables
-------------

Each of the ten gated units has a registered enable request on ``clk_en_o``, in
the order of ``kh_unit_e``. A unit is active in a cycle when its ``busy_i`` or
its ``wake_i`` is high. The request is high in the cycle after an active cycle
and in the three cycles after that, so it stays high for exactly 4 cycles after
the last active cycle and then falls. With ``IdleHold`` = 4 this is

``clk_en_o[u](t) = OR of active(u) over cycles t-1 to t-4, or clear(t), or dft_test_en_i(t-1)``.

Every request is high while ``rst_ni`` is low, so each unit takes the reset with
its clock running, as it takes a clear. The requests fall in the first cycle
after reset unless their unit is active. Note that the top level masks ready
outputs with the request, so a unit must keep its own readies low in reset.

Because the request is registered, a unit woken by a transfer offered in cycle t
has its clock from cycle t+1. The top level masks the unit's ready with its
enable, so the transfer waits for that cycle. ``dft_test_en_i`` forces every
request high from the next cycle, and the clock gates also take it directly.
During the clear cycle every request is high.

Time base
---------

A 16-bit counter runs from 0 to the prescaler value (TB_PRESCALE, 479 after
reset, so a tick every microsecond at 480 MHz). When the counter is at or above
the prescaler it returns to 0, ``tb_tick_o`` is high for the next cycle and
``tb_now_o`` advances by one. The period is prescaler + 1 cycles. A write of a
smaller prescaler takes effect at once, and a prescaler of 0 ticks in every
cycle.

Quiesce
-------

The quiesce request is ``quiesce_req_i`` OR the firmware bit PM_CTRL.QUIESCE.
``pm_ctl_o.stop_fetch`` follows it one cycle later. The acknowledge
(``quiesce_ack_o`` and ``pm_ctl_o.quiesced``) rises one cycle after a cycle in
which ``stop_fetch`` was already high and every ``busy_i`` was low in that cycle
and the one before. It then stays high while the request stays high, even when a
unit becomes busy again, for example with a completion that firmware posts. When
the request falls, the acknowledge and ``stop_fetch`` fall in the next cycle,
unless a drain holds ``stop_fetch``. Admin commands held by firmware do not keep
kh_cmdctx busy, so they do not hold the acknowledge off. Doorbells are recorded
by kh_regs throughout.

Drain and clear
---------------

A drain starts when ``drain_req_i`` (CC.EN cleared, from kh_regs) or
``flr_req_i`` is high while no drain runs. Both are levels.

======== ========================================================================
State    What happens
======== ========================================================================
Idle     Waits for a request.
Wait     ``stop_fetch`` and ``drain`` are high. Waits until every ``busy_i`` has
         been low for ``DrainQuiet`` (20) consecutive cycles in Wait.
Ack      The reset event is pending: PM_STATUS bit 3 and ``irq_o`` are high.
         Waits for a write of 1 to RESET_ACK.
Clear    ``clr_o`` is high for this one cycle, with every clock request high and
         ``pm_ctl_o.flr`` set for an FLR.
Done     ``drain`` is still high. ``drain_done_o`` pulses when the drain serves a
         controller reset.
Release  ``drain`` and ``stop_fetch`` fall. For an FLR, ``flr_done_o`` stays high
         until ``flr_req_i`` falls. Then back to Idle.
======== ========================================================================

The quiet count covers work that a unit can still pick up after every unit
has reported idle. kh_cmdctx sets the cancel bit of a command whose error event
it takes in the drain and is then idle, while kh_media sees that bit only
through its cancel scan and acts on it (frees READY slots, sends the done event)
up to 16 cycles later, a bound that kh_nvme asserts. A count of 20 keeps the
reset event, and so the clear, behind that work. ``DrainQuiet`` must stay above
that bound if the scan of kh_media is made slower.

The reasons (controller reset, FLR) are collected from the start of the drain
until the acknowledge, so an FLR that arrives during a controller-reset drain
makes the one clear an FLR clear, and both ``drain_done_o`` and ``flr_done_o``
follow. A request that arrives after the acknowledge starts a new drain when the
first one returns to Idle. ``pm_ctl_o.flr`` is high from the start of an FLR
drain until it returns to Idle. kh_pm is not cleared by its own ``clr_o``, and the
window settings are kept.

Firmware window (7)
-------------------

The window takes a request in every cycle from the cycle after reset and answers
it in the next cycle. Unlisted offsets answer with ``err``. Strobed bytes are
merged into RW registers.

====== ============= ====== ====== ===============================================================
Offset Name          Access Reset  Fields
====== ============= ====== ====== ===============================================================
000h   PM_STATUS     RO     0      0 quiescing (request high, no acknowledge yet), 1 quiesced,
                                   2 draining, 3 reset event pending, 4 reason controller reset,
                                   5 reason FLR, 10:8 drain state (0 Idle, 1 Wait, 2 Ack,
                                   3 Clear, 4 Done, 5 Release)
004h   PM_CTRL       RW     0      0 QUIESCE, firmware quiesce request
008h   RESET_ACK     WO     0      0 acknowledge the reset event (only in the Ack state)
00Ch   TB_PRESCALE   RW     479    15:0 prescaler, the tick period is this value + 1 cycles
010h   TB_NOW        RO     0      15:0 microsecond counter
014h   UNIT_BUSY     RO     0      9:0 ``busy_i`` of each gated unit
018h   UNIT_CLK_EN   RO     0      9:0 ``clk_en_o``
01Ch   UNIT_WAKE     RO     0      9:0 ``wake_i`` of each gated unit
====== ============= ====== ====== ===============================================================

Reset
-----

Every flop has the asynchronous reset. In the first cycle after reset the window
ready is low, so a request offered in that cycle is taken in the next one.

Tests
-----

``dv/unit/pm/tb_kh_pm.sv`` (tests ``pm`` and ``pm_seed3`` in ``dv/tests.txt``)
compares every output of kh_pm in every cycle with a cycle-level reference model
written from this page: the enable history of each unit, the quiesce handshake,
the drain states, the time base and the window registers. The run starts from
random flop values.

================ ==========================================================================
Phase            What it checks
================ ==========================================================================
hysteresis       a one-cycle busy or wake on each unit gives exactly 4 enabled cycles, and a
                 gap of 3 idle cycles keeps the enable up
random activity  random busy and wake at 30% and 3% density
test enable      every enable forced high and released
prescaler        tick periods of 480, 10 and 1 cycles
quiesce          with busy units, with idle units, by the firmware bit, acknowledge held
                 while a unit becomes busy
drain            controller reset, FLR, FLR arriving mid-drain, both with a quiesce request;
                 reset event, acknowledge, one-cycle clear with every enable high, done pulses
reset mid-drain  reset during a drain, then a window access in the first cycle after reset
random mix       40,000 cycles of random busy, wake, drain and FLR requests, quiesce, test
                 enable and window accesses with random strobes, checked every cycle; busy
                 at 8% per unit, and at 0.5% during a drain so that 20 quiet cycles occur
================ ==========================================================================

The random mix fails unless it reaches at least 10 clears, an FLR clear, a
``drain_done_o``, an ``flr_done_o``, a quiesce acknowledge and a window error.
kh_pm has no valid/ready outputs that can be held back, so the window requests
are the only backpressure the test applies.
