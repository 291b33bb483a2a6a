kh_irq
======

kh_irq holds the MSI-X table and pending bits of the 129 vectors, counts the
completion entries that kh_cpl reports per vector, and sends an MSI-X message
when a vector reaches its aggregation threshold or its aggregation time runs
out. It follows the Interrupt Coalescing and Interrupt Vector Configuration
features of the NVM Express base specification, with the time counted in
ticks of the 1 µs time base from kh_pm.

Aggregation
-----------

Each event on ``irq_evt_i`` names a vector, the number of entries in one
completion burst and the time-base stamp of that burst's AW. It passes two
register stages. The first computes the event's deadline, stamp + TIME - 1.
The second checks whether that deadline has passed and updates the vector:

* the admin vector 0, a vector with coalescing disabled, and any vector while
  THR is 0 fire at once;
* otherwise the entries are added to the vector's count, and the vector
  fires when the count exceeds THR (THR is 0's based, so THR = 7 fires at
  eight entries);
* the first event after a message arms the vector's timer with the deadline
  of that event, and a later event with an earlier deadline moves the
  deadline forward, so the timer runs from the AW of the oldest unsignalled
  entry and the wait for the B response counts against the time;
* an armed vector fires on the first step of the time base at or after its
  deadline, and an event whose deadline has already passed fires at once.

The deadline is one step before stamp + TIME because the stamp is the time
base rounded down at the AW. A message sent at that step leaves less than
TIME after the AW, even behind the messages of every other vector. Events of
one vector can come from several CQs, whose write responses are not ordered
with each other, which is why a later event can carry an earlier stamp.

An event whose vector is above 128 does not enter the second stage. Its
vector is queued as a firmware event in the window instead, and ``irq_o``
rises. kh_regs refuses a CQ with such a vector at creation, so the event
points to a fault elsewhere.

A fire clears the count and the timer. Deadlines are compared modulo
2\ :sup:`16`, which is why TIME is limited to 15 bits (32,767 µs).

The unit does not sample ``tb_tick_i``. The tick wakes the unit, but the
gated clock starts only in the following cycle, so the pulse itself can fall
between two edges the unit receives. The unit compares ``tb_now_i`` with the
value it saw in its previous cycle instead, and a change is a step of the
time base. Armed timers alone do not keep ``busy_o`` high.

Messages and masking
--------------------

A fired vector whose message cannot be sent because it is masked (its vector
control mask bit, ``msix_func_mask_i`` or ``msix_enable_i`` low) sets its
pending bit instead. A fired vector that is not masked waits for the message
engine, and a vector that waits and becomes masked moves to its pending bit.
Every vector that waits, or is pending and no longer masked, requests the
message engine, and ``kh_rr_arb`` picks one of them per cycle from a
registered vector. Picking a vector clears its wait and pending bits, and the
vector is left out of the next pick because the registered vector still shows
it. The engine reads the table entry, checks the mask again (a vector masked
in between goes back to its pending bit) and queues the message in a
four-entry queue in front of ``msix_msg_o``. A pick is made only while that
queue can take every message in flight. A fire that finds its vector still
waiting joins the waiting message, so a vector never has more than one
message waiting. The engine can send one message per cycle, so all 129
vectors fit well inside one 1 µs step.

The head of the queue is offered only while its vector is open. A head whose
vector is masked before its offer starts leaves the queue for its pending
bit, one per cycle, so the queue empties while the function is masked. An
offer that has started stays until it is taken (``offer_held_q``), because
the port does not allow a withdrawn offer. The function mask and MSI-X enable
gate a new offer in the cycle they change. A registered offer would already
be up in the cycle the function mask rises, so the two inputs reach
``msix_valid_o`` through one gate. This is a path from an input to an output
of the unit, which the port budget times at 20% of the period
(doc/synthesis.rst). The vector mask bits, the head's vector and its stale
mark (below) are flops.

Table writes and waiting messages
---------------------------------

A message carries the table entry as it is when its offer starts. A write of
a vector's address or data bytes is taken at once, but it reaches the RAM
only after the entry has been read and merged, at least three cycles later.
From the take until that RAM write, the engine does not pick the vector, and
every message of the vector that is already in the read stage, the load
stage or the queue (``kh_irq_msgq``) is marked stale, because its entry was
read before the write. The queue takes its pointers, count and head control
from ``kh_fifo_ctrl``, the ring control that ``kh_fifo`` also uses, and keeps
the messages and their stale marks itself. Every stored message is compared
with the written vector in the same cycle and marked in place, which needs its
entries in view, so ``kh_fifo``, whose ring is hidden behind its head, is not
used whole. A stale head is not offered. It goes back to its pending bit like a
masked head, and the vector is picked and read again. If the vector is
picked in the cycle of such a drop, that pick stands in for the dropped
message and the pending bit stays clear, so the message is not sent twice.
An offer that has already started is not affected, because it cannot be
withdrawn.

This covers a 64-bit write that unmasks a pending vector and gives it new
data in the same access, and a vector that is masked, rewritten and unmasked
while its message waits behind an offer that the port does not take. A stale
message can leave the PBA bit of a vector that is not masked set for a few
cycles.

Clock and pending bits
----------------------

Pending bits do not keep ``busy_o`` high, so the clock of the unit can stop
while pending bits wait for an unmask. A vector masked by its own bit can be
unmasked only by a table write, and the table request wakes the unit. The
function mask and MSI-X enable are levels that do not clock the unit, so
``pending_open_o`` is high while a pending bit is set for a vector whose own
mask bit is clear. The top level wakes the unit while that output is high,
``msix_enable_i`` is high and ``msix_func_mask_i`` is low. Pending bits under a
mask therefore never keep the clock on. With the clock stopped, the first
pending message is offered 5 cycles after the function opens: one cycle for
the clock-enable request of kh_pm, one for the registered request vector, and
one each for the pick, the read and the load. ``top_msix_unmask_gated``
reports this figure.

MSI-X table and PBA
-------------------

The table is reached from BAR0 through ``msix_req_i`` with 64-bit accesses and
byte strobes. Every request, read or write, is answered with exactly one
``msix_rsp_o.rvalid``, in order, and a write answers with zero data. One
request is served at a time.

==============  ========  ===========  ==============================================
Offset          Access    Reset        Fields
==============  ========  ===========  ==============================================
16v + 0         RW        0            message address, bits [1:0] read as zero
16v + 8         RW        see fields   [31:0] message data (reset 0), [32] mask bit
                                       (reset 1), [63:33] reserved, read as zero
PBA 8w          RO        0            bit v mod 64 of qword w = v / 64: vector v
                                       is pending
==============  ========  ===========  ==============================================

A write of the vector control bit sets the mask bit in the cycle the request
is taken, not with the answer. kh_regs queues the B of a table write in the
cycle it hands the beat over, so the B can leave in the next cycle, and by
then the bit keeps every new offer of the vector back. Requests are served
one at a time, so a read that was taken earlier has been answered before the
bit changes.

Entries 129 and above read as zero and ignore writes, as do PBA writes. The
address and data are kept in a single-port RAM of 129 x 94 bits
(``kh_sram_sp``), so a write of part of an entry reads the entry, merges the
written bytes and writes it back. A valid bit per entry makes an entry that
was never written since an FLR read as zero. The message engine has the RAM
port first.

Reset and clear
---------------

``rst_ni`` clears everything. A controller reset clear (``clr_i`` without
``pm_ctl_i.flr``) clears counts, timers, pending bits and waiting messages
and keeps the table and the mask bits. An FLR clear (``clr_i`` with
``pm_ctl_i.flr``) also empties the table and sets every mask bit. The window
settings are kept over both clears, and both clears empty the event queue
and its overflow bit.

A table request that was taken before a controller reset clear runs to its
end and is answered after the clear, because kh_regs has already sent the B
of a write and the clear keeps the table. Only an FLR clear returns the table
port to idle and drops an answer not yet given. ``busy_o`` stays high from
the take until the answer, so kh_pm sees a request in flight. No request is
taken in a clear cycle. The event queue and the one-cycle window answer are
the shared ``kh_fw_window``.

Firmware registers
------------------

Window 6. Every register is 32 bits. An unmapped offset, or a write to a
read-only register, answers with ``err``.

=============  ===========  ======  ============  ===============================================
Offset         Name         Access  Reset         Fields
=============  ===========  ======  ============  ===============================================
000h           COALESCE     RW      0000_0000h    [7:0] THR, entries 0's based; [30:16] TIME,
                                                  in ticks of the time base (1 µs); TIME is
                                                  written only when bytes 2 and 3 are both
                                                  strobed
004h           MSG_COUNT    RO      0000_0000h    messages sent since reset
010h to 020h   CD0..4       RW      0000_0000h    bit v mod 32 of word v / 32: coalescing
                                                  disabled for vector v
040h           STATUS       RO,     0000_0000h    [0] EVT, an event is queued;
                            W1C                   [1] OVF, an event was lost (write 1 to clear)
044h           EVENT        RO      0000_0000h    [7:0] vector of the oldest event, [31] valid
048h           EVENT_POP    WO      n/a           any write removes the oldest event
=============  ===========  ======  ============  ===============================================

Tests
-----

The testbench is ``dv/unit/irq/tb_irq.sv``. It takes ``+tb_seed=N`` to pick
another random stream.

==========  =========================================================================
Test        What it checks
==========  =========================================================================
``irq``     table reads and writes with random byte strobes against a model,
            entries beyond 128, PBA reads and ignored PBA writes; thresholds of 8, 1
            and 4 entries with vectors 0 and 7 never aggregated, at most one message
            per fire and per eight entries at threshold 8, every entry up to a
            vector's last fire signalled, and each message's address and data
            taken from the table; aggregation times of 4 ticks and 0, with stamps
            that lag the time base by up to two ticks and arrive out of order,
            every entry signalled within the step before stamp + TIME plus the
            pipeline and one message slot per active vector, which the test's
            40-cycle step keeps ahead of stamp + TIME; single events with TIME = 5
            and stamps 0 to 5 steps old, each signalled at exactly the step
            stamp + 4, or at once when that step has passed; vector mask,
            function mask and
            MSI-X disable with pending bits set and one message each on unmask,
            ``pending_open_o`` low while only a vector mask holds a bit, and high
            with ``busy_o`` low while the function mask or MSI-X disable holds
            them;
            vector masks written with and without the data bytes, the function
            mask and MSI-X disable toggled under traffic at 25% port ready,
            with no offer started for a vector masked from the cycle after its
            write was taken or under the function mask, no offer withdrawn or
            changed before it is taken, no pending bit left and every entry
            signalled after the last unmask; MSG_COUNT; events for vectors 129
            and above sending no message and
            raising ``irq_o`` with the vector in EVENT, six of them keeping the
            four oldest and setting OVF, a good event among them still
            signalled, and a clear emptying the queue; controller reset clear
            keeping the table and FLR clear
            emptying it; data, mask-only and address writes and reads taken 1
            to 6 cycles before a controller reset clear, each answered with
            ``busy_o`` high until the answer and found in the table after it,
            and writes taken 1 to 6 cycles before an FLR clear leaving the
            entry empty; reset in mid-traffic; ``busy_o`` low while only timers
            run. Random backpressure on the message port, a cycle watchdog
==========  =========================================================================

The phase of table requests at a clear was run against a deliberate test bug,
applied to a copy of the RTL and never to the product: a table port returned to
idle by every clear. ``irq`` fails on it at its ``busy_o`` check. With that
check turned into a message on a copy of the testbench, the assertion that only
an FLR clear drops a taken table request fails at the first controller reset
clear that meets a request, so the assertion is not vacuous.

Two more tests run one case each of the same testbench, chosen with
``+tb_case=``. ``irq_unmask_new_data`` unmasks a pending vector with one
64-bit write that also carries new message data, and expects one message
with the new data. ``irq_queued_new_data`` masks a vector whose message waits
behind an offer that the port does not take, writes new message data and
unmasks it, and expects the message to carry the new data.

The random timer phases check only that no entry waits too long. The exact
step of a timer is checked by the single events, and the threshold phases,
which run with TIME = 32,000, would show a timer that fires early as extra
messages.
