Protocol models
===============

Two Murphi models check the NVMe queue protocol and the kh_cpl posting
pipeline at the smallest sizes at which requests collide. The queue model
follows the protocol message by message between the host, host memory and
the controller. The pipeline model follows kh_cpl clock edge by clock edge,
with its staging table, pending lists, reserved tails and per-CQ write
tracking. Both check ownership, data, order and deadlock.

Each model has a few design-rule constants that are true in the
specification. Setting one to false gives a variant that breaks that rule, and
the run script checks that the variant finds its counterexample. This shows
that the checks can fail and that each rule is needed.

Running the models
------------------

You run the models with ``make model``, which calls ``model/run_models.sh``.
The target is not part of CI. It needs the Debian package ``rumur`` and a C
compiler. For each run the script applies the run's constants to a copy of the
model in ``build/model``, generates the verifier with rumur, compiles it with
``cc -std=c11 -O2 -mcx16 -lpthread``, runs it under a time limit and prints
one line with the result, the state count and the run time. It exits non-zero
if any run gives a result other than the expected one.

A run passes when a default configuration finds no error, or when a variant
finds the counterexample named in the script. Everything else fails: an
unexpected error, an expected counterexample that is not found, an uncovered
``cover`` property, a verifier that ends without a result, a compile error,
and a run that exceeds the time limit. The trace of every run is kept in
``build/model/<run>.log``.

.. list-table:: Script settings
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``MODEL_THREADS``
     - 2
     - verifier threads for default runs (variant runs use 1, so that the
       counterexample is a shortest one and is the same on every run)
   * - ``MODEL_TIME_LIMIT``
     - 300
     - seconds allowed per run
   * - ``MODEL_ONLY``
     - all runs
     - space-separated run names to run alone
   * - ``BUILD_DIR``
     - ``build``
     - build folder of the Makefile, whose ``model`` folder takes the
       generated models, verifiers and logs

Rumur's deadlock check is on in its stuttering form, which also reports a
state whose only moves lead back to itself. A ``liveness`` property in rumur
holds when, from every reachable state, some state that satisfies it can be
reached. It assumes no fairness, so it shows that progress is always possible
and not that it is certain. Tags and command IDs are symmetric (scalarset)
types, and every field that is idle is undefined, so that states that differ
only in stale values are counted once.

Queue protocol model
--------------------

``model/queue_protocol.m`` has three agents. The host driver writes SQ
entries, rings the SQ tail doorbell, consumes CQ entries by phase tag, rings
the CQ head doorbell at any later time (possibly after several entries),
clears CC.EN, and deletes and creates an SQ. Host memory answers SQ fetch
reads, takes data writes in any order (each burst has its own AWID), and takes
the CQ entry writes of one CQ in order (one AWID per CQ). The controller
arbitrates fetches from a registered ready bit, keeps a fetch-in-flight bit
per SQ, fetches into fetch slots and a fetch buffer, gives each entry a tag,
accepts and issues the command's data segments, retires the command when its
write tracker is empty, grants the completion a CQ slot against the reserved
tail, returns the tag on the entry's write response, and drains on a reset.

Every host AXI channel is a variable of its own, apart from the controller
state that expects it. A read response, data write response or CQ write
response that reaches a controller state which does not expect it is an
error, and so is any write that lands in a host buffer the host no longer
owns. A drain that cleared the controller too early is therefore reported
where the late response arrives (a copy of the model whose drain does not wait
for data bursts stops with "data write response with no burst outstanding").

A command is a Read that writes one data burst per host page. A command
completes in the host when its entry has been consumed.

.. list-table:: Queue model runs and sizes
   :header-rows: 1

   * - Run
     - Size and host behaviour
     - Purpose
   * - ``queue_base``
     - 1 SQ and 1 CQ of 3 entries, 2 tags, 3 CIDs, 2 pages per command,
       fetches of up to 2 entries, 1 fetch slot, fetch buffer of 2. The host
       may reset, delete and recreate the SQ, and write a CQ head past the
       reserved tail.
     - every safety property, deadlock, reset drain liveness
   * - ``queue_progress``
     - as ``queue_base`` without reset and delete
     - command liveness, which a reset or a delete would satisfy by dropping
       the commands
   * - ``queue_two_cq``
     - 2 SQs of 3 entries and 2 CQs of 2 entries, 2 tags, 2 CIDs per SQ,
       1 page, 2 fetch slots. The host never releases CQ 0.
     - a full CQ 0 never stops the commands of SQ 1

Its checks are listed below. Each message in quotes is what the verifier
prints.

* Each fetched entry completes exactly once, on its SQ, with its CID
  ("completion for a command that is not outstanding", "SQ fetch read an
  entry that is not new").
* The host never overwrites an SQ entry the controller has not read, which
  checks SQHD ("host overwrote an SQ entry the controller has not read").
  SQHD never moves backwards or past the host's tail ("SQHD passed the SQ
  tail or moved backwards").
* No completion entry is visible before every data write of its command
  ("completion entry visible before its data").
* No completion overwrites an entry the host has not released, and the phase
  tag inverts on every lap ("completion overwrote an entry the host has not
  released", "completion phase tag did not invert", "host took a stale CQ
  entry as new").
* A tag that has not yet posted holds exactly one outstanding command, and no
  tag is returned with a data burst outstanding (invariant "a tag holds
  exactly one outstanding command", "tag returned with a data burst
  outstanding").
* Fetched commands never exceed the room in their CQ (invariant, with the
  fetch credit rule).
* A delete completes only when the controller holds no command of the SQ, and
  a reset clears the controller only when no host transfer is in flight.
* No deadlock, every command of the last queue can complete (liveness), and
  every reset drain ends (liveness).

The queue model leaves out the following:

* Admin queues, firmware and the mailbox. A delete completion is one event,
  and the firmware acknowledge of a reset is not modelled.
* Interrupts, entry merging (one entry per CQ grant) and SQ arbitration
  weights.
* Walkers, PRP and SGL, the data buffer, media and the host-to-buffer
  direction. A command's data is its write bursts to host pages.
* Errors, SLVERR, abort and cancel, shutdown, FLR and quiesce.
* Invalid SQ tail doorbell values, and CQs shared by several SQs.
* The cycle timing of the ready bit. It is updated by a rule of its own, so
  it may lag the fetch state by any number of steps, more than the one cycle
  of the RTL.

Completion pipeline model
-------------------------

``model/cpl_pipeline.m`` is kh_cpl at the size of 2 CQs of 3 entries, a
merge limit of 2 and 3 tags. On each clock edge the following happens:

#. The request vector is registered from the current pending lists and room,
   so the grant stage sees it one cycle late.
#. The formation register issues its AW when AWREADY is high, and the burst
   joins its CQ's list of outstanding writes.
#. The grant register moves to formation when formation is free, and staging
   is read for its tags one cycle after the grant.
#. When the grant register is free, the grant stage takes the next CQ after
   the last one granted whose registered request is set and whose size,
   judged against the reserved tail in this cycle, is not zero. The size is
   the smallest of the pending entries, the merge limit, the entries left
   before the queue wraps, and the room. The grant pops the entries from the
   pending list and advances the CQ's reserved tail and phase at once.

The retire port, the CQ head doorbell and the write response arrive between
clock edges and are sampled by the next edge. Several can arrive before one
edge, which is more than the ports carry in one cycle, so the model covers
every one-per-cycle order and some orders the RTL cannot produce. A retire
writes staging by tag and appends the tag to its CQ's pending list. A write
response returns the tags of the burst and sends its interrupt event. A head
doorbell inside the window from the head to the reserved tail releases
entries, and one outside it is ignored. Host memory lands the writes of one
CQ in order.

Its checks are listed below.

* No entry overwrites one the host has not released, and the phase inverts
  ("completion overwrote an entry the host has not released", "completion
  phase tag did not invert", "host took a stale CQ entry as new").
* Each staged completion is posted exactly once ("staged completion posted
  twice", and the liveness property "every staged completion can be posted
  and its tag returned").
* Write responses return in order per CQ, and an interrupt event is sent only
  when every earlier entry of its CQ is visible ("interrupt event sent before
  an earlier entry of its CQ is visible").
* A reused tag never overwrites staging ("staging entry overwritten by a
  reused tag", "staging entry changed between grant and formation").
* The pending lists hold exactly the pending entries (invariant), and there is
  no deadlock.

The pipeline model leaves out the following:

* The SQHD value. The queue model checks how SQHD is used.
* The AW time stamp carried by interrupt events, and the kh_irq aggregation
  timers, because the stamp changes no order or ownership.
* W beats (a burst is one step), the 4 KiB limit on a burst, SLVERR on a CQ
  write, and reset.
* Admin completions posted by firmware.

A run with 4 entries per CQ was made once by hand and found no error. It took
about three minutes on its own, too close to the time limit on a shared
machine, so ``make model`` runs 3 entries.

Results
-------

The table shows what ``make model`` printed with two threads on the shared
8-core build machine. Times are the verifier's wall-clock time and change with
machine load. The whole target took about 8 minutes, compiling included. A
variant's state count is the number of states explored when the
counterexample was found, and it is the same on every run.

.. list-table:: Model results
   :header-rows: 1

   * - Run
     - Changed from the default
     - Expected
     - Result
     - States
     - Time
   * - ``queue_base``
     - none
     - no error
     - no error
     - 1,493,292
     - 72 s
   * - ``queue_progress``
     - no reset, no delete
     - no error
     - no error
     - 119,450
     - 7 s
   * - ``queue_two_cq``
     - two queue pairs, host holds CQ 0
     - no error
     - no error
     - 1,008,768
     - 68 s
   * - ``queue_two_cq_no_credit``
     - as ``queue_two_cq``, no fetch credit
     - deadlock
     - deadlock
     - 943,235
     - 40 s
   * - ``queue_two_cq_no_credit_live``
     - as above, 2-entry SQs, 1 tag, 1 CID, deadlock check off
     - liveness violated
     - liveness violated
     - 16,160
     - 0 s
   * - ``queue_count_at_tag``
     - per-SQ count taken with the tag
     - delete too early
     - delete too early
     - 36
     - 0 s
   * - ``queue_head_at_grant``
     - SQ head advanced at the fetch grant, 4-entry SQ and CQ, 5 CIDs, 1 tag
     - SQ entry overwritten
     - SQ entry overwritten
     - 1,650
     - 0 s
   * - ``queue_track_at_issue``
     - write tracker counts at AW issue
     - completion before data
     - completion before data
     - 151
     - 0 s
   * - ``queue_no_grant_mask``
     - grant not masked by the fetch-in-flight bit, 2 fetch slots
     - entry fetched twice
     - entry fetched twice
     - 37
     - 0 s
   * - ``cpl_base``
     - none
     - no error
     - no error
     - 553,248
     - 41 s
   * - ``cpl_posted_tail_room``
     - room judged against the posted tail
     - entry overwritten
     - entry overwritten
     - 14,548
     - 1 s
   * - ``cpl_tag_at_retire``
     - tag returned at retire
     - staging overwritten
     - staging overwritten
     - 36
     - 1 s
   * - ``cpl_awid_per_burst``
     - one AWID per burst
     - interrupt too early
     - interrupt too early
     - 574
     - 0 s

Rules the specification must state
----------------------------------

The models fix the following rules. Each one must be stated in the
specification, and the run named with it shows what breaks without it.

.. list-table::
   :header-rows: 1

   * - Rule
     - Shown by
   * - The SQ head in the pointer file advances when the last beat of a fetch
       arrives, never at the grant. The SQHD field of an entry is that SQ head
       when kh_cpl forms the entry.
     - ``queue_head_at_grant``
   * - The grant of a fetch sets the SQ's fetch-in-flight bit, and the bit
       masks the SQ from the next cycle whatever the registered ready set
       shows.
     - ``queue_no_grant_mask``
   * - An I/O fetch is granted for at most as many entries as its CQ has free
       entries (entries minus one, minus reserved entries not yet released),
       less the commands of that CQ that are fetched but not yet granted a CQ
       slot. The plan does not have this rule. Without it, a CQ that the host
       does not release fills the tag pool with staged completions and the
       commands of every other queue wait for a tag forever.
     - ``queue_two_cq_no_credit``, ``queue_two_cq_no_credit_live``
   * - The per-SQ count of commands in flight rises by the number of entries
       at the fetch grant and falls by one on the write response of each
       completion entry. A Delete I/O SQ completes only when the count is
       zero. Entries that were never fetched are dropped, and the host treats
       them as aborted.
     - ``queue_count_at_tag``
   * - The write tracker counts a burst when kh_dmawr accepts its segment. The
       host phase is done when the last-marked segment has been accepted and
       the count is zero.
     - ``queue_track_at_issue``
   * - The tag is returned to the pool on the write response of the burst
       that carries the command's completion entry, never earlier.
     - ``cpl_tag_at_retire``
   * - A grant reserves its entries by advancing the CQ tail and phase in the
       grant cycle. Room for every grant is judged against that reserved tail
       in the grant cycle, even when the request vector that selected the CQ
       is a cycle old.
     - ``cpl_posted_tail_room``
   * - All bursts of one CQ carry one AWID, and its interrupt event is sent
       only after the burst's write response.
     - ``cpl_awid_per_burst``
   * - A CQ head doorbell is accepted when the new head lies in ring order
       from the current head up to the reserved tail. Any other value is
       ignored and raises the Invalid Doorbell Write Value asynchronous event
       of the NVM Express base specification. A value inside the window that
       releases entries not yet written is accepted, because the controller
       cannot tell it apart.
     - ``queue_base``
   * - A CQ can have more bursts outstanding than it has usable entries,
       because the host may consume and release an entry before its write
       response returns, and kh_cpl may then reserve that entry again. The
       per-CQ tracking of outstanding bursts is sized by the number of tags.
     - found in ``queue_two_cq``, see below
   * - A reset drain stops the fetch and every issue point. Data segments
       accepted but not issued are dropped, fetch data that arrives during the
       drain is discarded, and a completion write response during the drain
       returns its tag as usual. The clear waits until every issued fetch
       read, data write and CQ write has its response.
     - ``queue_base``

Counterexamples and tests
-------------------------

Every counterexample becomes a test. None of these tests exists yet, so each
is listed as a test to be written.

.. list-table::
   :header-rows: 1

   * - Run and test
     - Stimulus
     - Expected
     - Seen in the variant
   * - ``queue_two_cq_no_credit``, test to be written:
       ``top_full_cq_no_tag_starvation``
     - Two queue pairs, the host never rings the CQ 0 head doorbell, and CQ 0
       fills. SQ 0 keeps submitting until its commands take every I/O tag,
       then SQ 1 submits.
     - SQ 0 is not fetched while CQ 0 has no room, and the SQ 1 commands
       complete.
     - Both tags hold staged completions for the full CQ 0, the SQ 1 command
       waits in the fetch buffer for a tag, and nothing can move.
   * - ``queue_count_at_tag``, test to be written:
       ``top_delete_sq_with_fetch_in_flight``
     - The host rings an SQ tail doorbell and sends Delete I/O SQ while the
       fetch read is in flight. A second case holds the entry in the fetch
       buffer by keeping every tag busy.
     - The delete completes after the fetched command's completion entry has
       its write response.
     - The delete completes at once, while the controller still holds the
       fetched entry.
   * - ``queue_head_at_grant``, test to be written:
       ``top_sqhd_after_fetch_data``
     - One command is in flight while a fetch of two entries waits for its
       read data. The in-flight command completes, and the host refills the
       SQ up to the head that the completion reports.
     - SQHD does not cover the two entries until their read data arrives, so
       the host cannot overwrite them.
     - SQHD covers the two unread entries, and the host overwrites one of
       them before the controller reads it.
   * - ``queue_track_at_issue``, test to be written:
       ``top_cpl_after_last_data_response``
     - A Read whose segments are all accepted by kh_dmawr before any AW is
       issued, with AW held back by the host.
     - The completion entry is written after the last data write response.
     - The completion entry is written while no data burst has been issued.
   * - ``queue_no_grant_mask``, test to be written:
       ``sqarb_grant_masks_stale_ready``
     - One SQ with two new entries, and two free fetch slots.
     - The SQ is granted once until its fetch data arrives.
     - The stale ready set grants the SQ again in the next cycle, and the same
       entries are fetched twice.
   * - ``cpl_posted_tail_room``, test to be written:
       ``cpl_merge_reserved_tail``
     - A CQ of 3 entries that the host does not release. Completion A is
       granted slot 0 and its AW is held one cycle. B and C retire meanwhile,
       and a fourth completion D follows after A's write response.
     - B is granted slot 1, and C and D wait for the host to release entries.
     - In the cycle that issues A's AW, B and C are sized against the posted
       tail and granted slots 1 and 2. D is then granted slot 0 and
       overwrites A before the host has read it.
   * - ``cpl_tag_at_retire``, test to be written: ``top_cq_full_tag_reuse``
     - A full CQ holds a staged completion on tag T. A new command takes T
       and fails its entry checks, so it retires at once.
     - T is not free until the first entry's write response, so the new
       command takes another tag.
     - The new completion overwrites staging for T and its pending list link,
       so one completion is lost.
   * - ``cpl_awid_per_burst``, test to be written:
       ``top_irq_after_earlier_entries``
     - Two bursts for one CQ, with the host memory model answering the second
       one first.
     - The second burst's write response, and its interrupt event, come after
       the first.
     - The interrupt event for the second burst is sent while the first
       entry is not yet visible.
   * - Found while sizing ``queue_two_cq``, test to be written:
       ``top_cq_release_before_response``
     - A CQ of 2 entries. The host consumes each entry and rings the head
       doorbell before the host memory model returns the write response.
     - kh_cpl posts into the released entry while the older burst is still
       outstanding, and both write responses are matched in order.
     - The model's list of outstanding bursts, sized by the CQ's usable
       entries, overflowed.
