Doorbell scheduler
==================

``omr_sched`` (``rtl/sched``) decides which send queue the segmenter serves next: it takes SQ
doorbells through a 64-deep FIFO, coalesces them through the per-queue active bits, keeps each
queue's producer index, service class, enable and burst, schedules the four classes by deficit
round-robin with round-robin inside each class, and re-queues, idles or parks a queue when the
segmenter reports the end of its service (the queue scheduler of *JingZhao: A Framework for
Rapid NIC Prototyping in the Domain-Specific-Network Era*, section 4.1.2). Ports are in the
*Unit interfaces* chapter.

.. contents::
   :local:

Parameters and ports
--------------------

``QID_W`` (checked to be ``$clog2(NUM_QP + NUM_RAW)``), ``NUM_QP``, ``NUM_RAW``. At most
``OMR_SCHED_AHEAD`` (8) dispatches are outstanding.

Channels: ``s_sqdb`` (queue, producer index), ``m_dsp`` (queue, producer index, burst, class),
``s_rpt`` (queue, consumer index, bytes, packets, reason, wake tick), ``s_kick`` (requester
retransmission: queue and kind, ``s_kick_rwd`` set for a rewind, clear for progress),
``s_ekick`` (error controller), ``s_inv`` (queue: the register block's
``QP_CMD`` INVAL, Re-creation below), ``m_warm`` (wake-up arms to the timer wheel:
queue, tick), ``s_wake`` (wake-ups from the wheel: queue), ``wheel_now`` (the wheel's tick
count), the register bus of block 0x001000, ``init_done`` (reset sweep finished) and
``ev_pulse[16]``. The report's packet count is used only to count dispatches that found no
tokens (``NOTOK_COUNT``).

Structure
---------

Doorbell FIFO
   ``omr_ram_fifo``, 64 entries of {queue, producer index}. Its ready back-pressures the
   register block, so no doorbell is dropped.

Per-queue tables (``omr_sched_tab``)
   Two single-port RAMs of ``NUM_QP + NUM_RAW`` entries: the state RAM {active, parked, kick,
   enable, class, error mark, parked on tokens, wake-up linked, wake tick[16], doorbell mark,
   progress kick} (27 bits; its active bits are the active-queue bitmap) and the
   producer-index RAM {producer index, burst} with byte lanes. A sweep clears both after reset (one entry per
   cycle: 16,448 cycles at enclosure-100g, 68 at boot-25g); nothing is scheduled before it ends.

Class queues and DRR (``omr_sched_drr``)
   One ``omr_dmq`` with four queues (the classes) and one slot per queue index, so it can never
   run out: a queue is in at most one class queue. A count per class says whether the class has
   queues waiting. Deficit round-robin picks the class; inside it the class queue's FIFO order is
   round-robin among its queues.

Table operations
----------------

One operation at a time from round-robin over doorbells, reports, kicks, error kicks, queue
table commands, wake-ups and invalidations. The tables run in two phases: in a phase-0 cycle
the operation reads the state (and writes or reads the producer-index RAM), in the following
phase-1 cycle it decides and writes the state back. Phase-1 cycles give the producer-index RAM
to the dispatch read. One operation therefore takes two cycles and the next one reads after
the previous one's write: no forwarding is needed, and all operations on a queue take effect in
the order they were taken.

=================  =====================================================================
operation          effect
=================  =====================================================================
doorbell           producer index written; an enabled queue that is not active, or parked
                   with its error mark, becomes active and is enqueued in its class (so a
                   queue whose flush ended at a failing block, or whose context read failed,
                   is served again once per doorbell); an active queue (queued, in service or
                   parked on a full window) only gets the new index (coalesced), and a queued
                   or in-service one its doorbell mark
report             class charged with the bytes; one dispatch credit back; then: disabled
                   queue: idle. No tokens: parked on tokens with the report's wake tick
                   stored; a wake-up arm (queue, tick) is sent unless the queue's wake-up
                   entry is still linked (below); a kick of the service is dropped. Window
                   full or error: parked (an error also sets the queue's error mark), unless
                   a kick (rewind or error kick) arrived during the service, for a window
                   full also a progress kick, or, for an error, the doorbell mark is set
                   (then enqueued). Burst done, no work: enqueued if the reported consumer
                   index differs from the producer index or a kick (rewind or error kick)
                   arrived, else idle (a progress kick adds no work). Every report clears the
                   kick, the progress kick and the doorbell mark
kick (rewind)      requester retransmission rewound the queue (a NAK sequence, a timeout, the
                   end of an RNR wait, an implied NAK; a one-packet replay too, which the
                   segmenter may apply Go-Back-N): an enabled idle queue, or one parked on a
                   window or an error, becomes active and is enqueued; a queue parked on
                   tokens stays parked (its bucket is still empty; its service at the wake-up
                   reads the newer context); another active queue (queued or in service) has
                   its kick bit set
kick (progress)    requester retransmission advanced UNA_PSN (with it CPL_IDX, and RD_RET when
                   a Read retired) without a rewind: a queue parked on a full window (enabled,
                   parked, not on tokens, no error mark) becomes active and is enqueued; an
                   active queue (queued or in service) has its progress kick bit set; any
                   other queue (idle, parked on tokens, parked by an error, disabled) is left
                   as it is
error kick         as a kick, and a queue parked on tokens is enqueued too (the flush needs no
                   tokens); its wake-up entry stays linked and is ignored when it fires
table write        enable, class and burst written, the producer index kept; enabling a queue
                   that is not active, or parked (on tokens too), makes it active and enqueues
                   it (its service reports no work if there is none: a queue disabled while
                   parked or with work recorded is served again)
table read         producer index, burst, class and state into ``QT_RESULT``
wake-up            the wake-up entry is no longer linked. A queue parked on tokens: disabled,
                   idle; wake tick due (at or before ``wheel_now``), enqueued; not yet due
                   (the wheel fires a tick more than ``TIMER_SLOTS - 1`` ahead early), the
                   arm is sent again for the stored tick. Any other queue: nothing (the park
                   was ended by an error kick, a table write or an invalidation)
invalidation       producer index 0 (burst, enable and class kept); kick, progress kick,
                   doorbell mark, park, error mark and token park cleared. A queue not active
                   or parked becomes idle; a queue queued or in service stays active with its
                   kick set (Re-creation, below); a linked wake-up entry stays linked
=================  =====================================================================

A doorbell that lands while its queue is in service only updates the producer index; the
scheduler alone compares it with the reported consumer index, so the doorbell is never lost. A
service that ends with an error report compares nothing (its consumer index can be unknown,
after a context fill error): the doorbell mark stands for the doorbell, and the report
enqueues the queue once more, as the doorbell would have served the queue parked by that
report; with no doorbell during the service the queue parks with its error mark until the next
one (one service per doorbell, so a persistent error does not make the queue spin). Which
service that is, a flush or WQEs, the segmenter decides from the context it reads (a queue the
error controller moved to ERROR is flushed, not served). A queue is enqueued only when it
becomes active or when its service ends, and dispatched only out of its class queue or by the
bypass below, so it is never dispatched twice at once. A kick during a service (window
progress or a rewind while the segmenter still saw the old window) is remembered in the kick
bit or the progress kick bit, so the window-full report of that service does not park the
queue for good. A doorbell on a queue parked on tokens only writes the producer index (the
queue is active): the work is recorded and served after the wake-up.

Kick kinds
----------

Requester retransmission kicks a queue on every event that advances UNA_PSN or rewinds the
segmenter (*Requester retransmission*, ACK and NAK processing), and says which (``s_kick_rwd``).
A rewind moves the queue's send position back, so it needs a service whatever the queue's
state, but for a queue parked on tokens (its service at the wake-up reads the rewound
context) and a disabled one (the table's kick (rewind) row). Progress only opens room, and room
matters only to a service that stopped, or may stop, on a full window. The wake-ups a
progress kick must give, and where each is kept:

* a queue parked on a full window (WINDOW - (NPSN - UNA_PSN) zero at its service), on a fence
  (its fenced WQE waits for CPL_IDX to reach it) or on the outstanding-Read limit (its Read
  waits for RD_RET): all three report a full window (*WQE parser and segmenter*, Checks before
  every packet, Fence, Outstanding Reads) and park; the progress kick enqueues the queue;
* a queue queued or in service whose service may have read the older state: the progress kick
  bit makes that service's window-full report enqueue the queue again instead of parking it.

A progress kick gives nothing else, and is dropped: an idle queue has reported no work (its
consumer index reached the producer index) and is served again by its next doorbell; a queue
parked on tokens by its wake-up (its service then reads the newer context); a queue parked by
an error by its next doorbell or the error controller's kick; a disabled queue by the table
write that enables it. The service that a kick starts reads the context after the progress
was written: requester retransmission sends a kick only once the context cache has taken the
event's context write and the segmenter its rewind (*Requester retransmission*, Ordering and
hazards), so the new state is in the context cache before the service's READ is requested.
The progress kick bit is set also for a queue still waiting in its class queue, whose service
will read the newer state anyway; if that service reports a full window, the queue is served
once more (a service that then finds the window still full parks it).
Why the kinds: each ACK advances UNA_PSN, so a progress kick that served an idle queue would
cost, per ACK, a service with nothing to send (a context READ and a write-back on the context
cache's one lookup per cycle, beside requester retransmission's own READ and WRITE of that
ACK); ACKs arriving for queues that have gone idle then take the context cache's cycles
twice over.

Re-creation
-----------

A queue created again under the same QPN (``QP_CMD`` INVAL in firmware's creation sequence,
*Register map*, QP commands) starts its rings at index 0 and must not run on the producer
index, park or marks of its older incarnation. The register block hands the INVAL to the
scheduler (``s_inv``) after the context cache has answered and before the descriptor cell
invalidation, and the INVAL's write completes only once the scheduler has taken it, so the
scheduler entry write that follows in the sequence finds it done.

Order. The table takes the invalidation only while the doorbell FIFO is empty; no doorbell
enters meanwhile (the register block serves one access at a time) and the table drains the
FIFO on its own, so the wait is bounded (at most 64 doorbells, one table operation each).
Every doorbell written before the INVAL has then written its producer index, and none writes
it after. Every dispatch read after the invalidation carries producer index 0. A service of the
older queue that the segmenter holds is ended by the INVAL's stop, which follows (*WQE parser
and segmenter*, Stops).

Operation. In its phase-0 cycle the invalidation writes producer index 0 (the index lanes of
the producer-index RAM; the burst lane is kept); in its phase-1 cycle it clears the park, the
error mark, the token park, the kick and the doorbell mark. A queue that was idle or parked
becomes idle. A queue in a class queue or in service stays active (it is in a list or a slot)
with its kick set, so the report of that service enqueues it again whatever its reason (no
tokens excepted: that parks it, to be woken) and the new queue is served once on its own
context. Enable, class and burst are kept; the scheduler entry write of the sequence sets
them, finds the queue idle, and enqueues it: its dispatch carries producer index 0 and its
service reports no work until firmware posts. A wake-up entry still linked stays linked (the
wheel owns the link); its wake-up finds the queue not parked on tokens and only clears the
linked bit. The class queues hold no queue twice (a queue in one stays active), and the
deficits and dispatch credits are per class and per scheduler, not per queue.

A table write writes only the burst lane of the producer-index RAM: changing the class or the
burst of a running queue keeps its producer index.

Rate-limiter wake-up
--------------------

A service that stops on an empty token bucket (*WQE parser and segmenter*, Checks before every
packet) reports no tokens with the tick at which the bucket holds the stopped packet's tokens.
The scheduler parks the queue: it is in no class queue and is not dispatched until the wake-up,
so a queue without tokens is never retried. The wake-up goes through the timer wheel of
requester retransmission (*Requester retransmission*, Wheel), in lists of their own: one entry
per queue (``NUM_QP + NUM_RAW`` entries), linked in the slot of its tick and walked when the
wheel reaches that slot, like the retransmit entries. The wheel does not store ticks; the
scheduler keeps the wake tick in the queue's state word and decides at each wake-up whether it
is due, so a tick more than ``TIMER_SLOTS - 1`` ahead (at boot-25g, 64 slots, any wait past 63
ticks) costs one early wake-up per ``TIMER_SLOTS - 1`` ticks and a new arm, not a dispatch.

Linked bit
   An entry may be in one list only. The linked bit is set when an arm is sent and cleared
   when its wake-up is taken (the wheel has then unlinked the entry). A no-tokens report of a
   queue whose entry is still linked (its earlier park was ended by an error kick or a table
   write, and the old wake-up has not fired yet) stores the new tick and sends no arm: the old
   entry's wake-up finds the new tick and wakes the queue or arms it again. Such a queue wakes
   at the later of the two ticks (Limits).
Arm queue
   Arms leave through a 4-entry FIFO to the wheel. Each arm comes from the decision of a report
   or a wake-up, and such an operation is taken only while the FIFO has room for one more arm
   counting the one a decision of the previous cycle is pushing, so no arm is ever dropped
   (checker ``omr_sched_chk``). The wheel takes arms while it walks a list, so the FIFO drains
   while the scheduler holds back wake-ups: no loop of waits.
Wake-up channel
   The wheel's wake-ups pass a skid buffer into the table's round-robin (a register stage
   between the wheel's list walk and the table arbiter). A wake-up waits there until the table
   takes it; the wheel walks one entry per wake-up taken and detaches no further slot before
   its walk ends, so none is lost. With many queues parked for one tick, their wake-ups take
   one table operation each (two cycles, shared with doorbells and reports).
Ticks
   The segmenter's tick count and the wheel's count the same ``cfg_tick`` pulses from reset;
   the wheel's count lags while it walks a list (pending ticks) and a slot is reached only when
   the count reaches its tick, so a wake-up never comes before the segmenter's count has
   reached the wake tick, and the next service's refill holds the packet's tokens.

Deficit round-robin
-------------------

Each class has a quantum (``QUANTUM0..3``, bytes, 0 counts as 1) and a signed deficit. In each
phase-1 cycle the class in turn dispatches its head queue if it has queues waiting and a
positive deficit; otherwise the turn passes to the next class, which gains its quantum if it has
queues waiting, or else keeps at most one quantum (a class whose queues are all in service keeps
its share for when they return). Reports charge their bytes (frame bytes: payload plus headers
and CRC) in phase-0 cycles, so each deficit sees one add per cycle. A charge arrives after the
service, up to eight services late: a class may overdraw, and its next turns pay the debt, but a
deficit never goes below minus four quanta, so a service far longer than the quantum (a long
burst) cannot stall its class for many rounds and the scheduler stays work-conserving. The
shares follow the quanta when each is large against the bytes of one service times the services
in flight; firmware should set a quantum of at least a burst of MTU-sized packets.

Dispatch: the class queue answers two cycles after the dequeue (again in phase 1), the producer
index and burst are read in that cycle, and the dispatch enters a 4-entry FIFO the cycle after
(room and the credit are checked before the dequeue). An empty FIFO is passed by: the dispatch
is offered to the segmenter in the cycle it would be pushed and pushed only if not taken, so
the FIFO order is kept. One dispatch every two cycles at most.
Freeze (``CTRL[0]``) stops dequeues; a write of ``CTRL[1]`` allows exactly one while frozen.

Idle-class bypass: a table decision that would enqueue a queue (doorbell of an idle queue,
report with work left, kick, enable) skips the class queue when that class holds no queue and
no enqueue is landing, its deficit is positive, dispatch is allowed (credit, FIFO room, not
frozen or stepping) and the dispatch read stage is free in that phase-1 cycle (no dequeue and no
class-queue answer). The queue's producer index and burst are then read in the decision cycle
itself (the doorbell wrote the index in the cycle before) and the dispatch enters the FIFO the
next cycle, through the same read stage as a dequeued queue. A bypass counts as the class's
dispatch (credit, charge at its report); only the turn order of DRR is not consulted, as the
class has nothing waiting. A class with queues waiting never bypasses, so the round-robin within
it is kept.

Latency: with the bypass, a doorbell of an idle queue is offered on ``m_dsp`` two cycles after
the table took it from the doorbell FIFO (decision, producer-index read with the FIFO passed
by), three when it waited one cycle for a phase-0 cycle; the doorbell FIFO passes a word to its
output in one cycle when it is empty, so the dispatch is taken three or four cycles after the
doorbell entered the doorbell FIFO (budget 4). Without the bypass (its class has queues waiting) the
queue is enqueued two cycles after the table took it and dispatched about seven cycles after
that when its class has the turn. Measured in ``e2e_write1_enc`` with the latency probe of
``dv/probes``: the segmenter took the dispatch 4 cycles after the doorbell entered the doorbell FIFO
(budget: 4 from the doorbell FIFO to dispatch). The end-to-end figure that includes it is the
test's ``doorbell_to_tx`` (92 core cycles, *WQE parser and segmenter* chapter).

Registers (block 0x001000)
--------------------------

======  ===========  ====  =======  =========================================================
offset  name         mode  reset    content
======  ===========  ====  =======  =========================================================
0x000   CTRL         RW    0        [0] freeze; [1] write 1: one dispatch while frozen
0x004   STATUS       RO    —        [0] reset sweep done, [1] frozen, [2] step pending,
                                    [15:8] dispatches outstanding, [22:16] doorbell FIFO count
0x010   QUANTUM0..3  RW    8192     [23:0] bytes per turn of class 0..3 (0x010, 0x014, ...)
0x020   DEFICIT0..3  RO    0        signed deficit of class 0..3
0x040   QT_QID       RW    0        [14:0] queue of the next table command
0x044   QT_DATA      RW    0        [7:0] burst (0 counts as 1), [9:8] class, [16] enable
0x048   QT_CMD       WO    —        [0] 1: write QT_DATA to the queue's entry, 0: read it
0x04C   QT_RESULT    RO    —        [15:0] producer index, [23:16] burst, [25:24] class,
                                    [26] enable, [27] active, [28] parked, [29] kick,
                                    [30] parked on tokens, [31] wake-up entry linked
0x050   LAST_DSP     RO    0        [QID_W-1:0] queue and [QID_W+1:QID_W] class of the last
                                    dispatch, [31] a dispatch happened
0x054   DSP_COUNT    RO    0        dispatches (wrapping)
0x058   NOTOK_COUNT  RO    0        dispatches that found no tokens: reports with reason no
                                    tokens and no packet sent (wrapping). With the wake-up a
                                    queue is dispatched only when its bucket holds its next
                                    packet's tokens; a count here is a retry (Limits)
0x05C   WAKE_COUNT   RO    0        wake-ups that made a queue parked on tokens ready
                                    (wrapping)
0x060   TPARK_COUNT  RO    0        reports that parked a queue on tokens (wrapping)
======  ===========  ====  =======  =========================================================

Registers answer the cycle after the access; a ``QT_CMD`` write answers when the command has
been executed (within 16 cycles), or at once with an error before the reset sweep has finished.
Other offsets answer with an error. After reset every queue is disabled: firmware programs a
queue's entry (enable, class, burst) when it creates the QP, after the ``QP_CMD`` INVAL that
set its producer index to 0 (*Register map*, QP commands; Re-creation above).

Events
------

=====  ==========================================================
bit    event
=====  ==========================================================
0      doorbell taken from the FIFO
1      doorbell of an active queue (coalesced)
2..5   dispatch of class 0..3
6..10  report: burst done, no work, window full, no tokens, error
11     kick
12     error kick
13     queue parked (window full or error)
14     dispatch that found no tokens (as ``NOTOK_COUNT``)
15     wake-up made a queue parked on tokens ready
=====  ==========================================================

Rate-limiter wake-up, measured
------------------------------

``make test TESTS='rc_rate_park_boot'`` (five QPs on A at 128, 64, 32, 16 and 2 bytes per
tick, TOKEN_DEPTH two packets, 256-byte single-packet Writes, TICK 128 core cycles; the
2-byte QP waits 128 ticks, past the 64-slot wheel, so its wake-ups fire early and are linked
again): ``NOTOK_COUNT`` 0, ``TPARK_COUNT`` 18, ``WAKE_COUNT`` 18; every gap of a QP's data
frames after its first two within a tick of P / R ticks (the test's window of one tick and
300 cycles either side); mean gaps from the second frame on of 217.5, 460.0, 958.5, 1,965.0
and 16,199.5 core cycles against 256, 512, 1,024, 2,048 and 16,384: the first wait counts
from the first service's refill tick, while that service's two frames left later (its WQEs
came from memory, and late in its tick), so the mean over four waits or fewer is short by
that offset. In the dump of A's frames of that run (read by a script outside the project)
the 128-byte QP has one gap of one tick (126 cycles) after one of about three ticks counted
from its refill tick: consistent with a service whose refill came a tick after its wake tick
and a next wake tick a tick earlier, as the bucket arithmetic gives (not traced to signals).
``make test TESTS='rc_rate_park_enc'`` (the same traffic at enclosure-100g, 1,024 slots: no
early fire): ``NOTOK_COUNT`` 0, ``TPARK_COUNT`` 18, ``WAKE_COUNT`` 18, every gap in the window;
mean gaps from the second frame on of 231.5, 483.0, 990.8, 2,011.8 and 16,301.5 cycles against
256, 512, 1,024, 2,048 and 16,384 (the same first-wait offset); in the frame dump the gaps
after the first wait are 256, 257, 255; 514, 504, 514; 1,018, 1,014, 1,024; 2,038, 2,042,
2,058 and 16,383 cycles. The figure of 64 QPs at eight rates (each within 2% of its setting,
the architecture's) is measured by ``rc_rate_8_enc``: worst 0.43% in a ``.ci/run``.

Checkers
--------

``dv/checkers/omr_sched_chk.sv`` (ports: channel rules, no queue dispatched while in service,
reports only for queues in service, at most eight outstanding, register answers within 64
cycles; wake-up channels: arm and wake-up rules, no queue armed twice before its wake-up, no
wake-up of a queue not armed, no dispatch of a queue parked on tokens before its wake-up;
invalidation: channel rules, every dispatch read of an invalidated queue returns producer
index 0 until a doorbell of it enters the doorbell FIFO),
``omr_sched_tab_chk`` (phase discipline of the single-port tables, one-hot grant, an arm pushed
only into a FIFO with room, an invalidation taken only with the doorbell FIFO empty; a progress
kick enqueues only a queue parked on its window and never an idle one, and a report with no
work left and neither a window-full nor an error reason enqueues its queue only with the kick
bit of a rewind or error kick set),
``omr_sched_drr_chk`` (enqueues always accepted, dequeues only of classes with queues and a
positive deficit, never an empty answer, dispatch FIFO room, credits, a bypass only where
allowed and never beside a dequeue or a class-queue answer).

Not built and limits
--------------------

* A queue disabled while it waits in its class queue is still dispatched once; the report of
  that service makes it idle.
* Changing a queued queue's class takes effect at its next enqueue; its report charges the new
  class.
* A queue whose wake-up entry is still linked from a park that an error kick, a table write or
  an invalidation ended (firmware re-creating the QP) wakes at the old entry's tick when that
  is later than the new one: the entry cannot be moved in its singly linked list without a
  search. No test provokes it.
* A dispatch of the queue read before the invalidation and taken by the segmenter only after
  the INVAL's stop (at most six are on their way: two class-queue answers, the read stage and
  the 4-entry dispatch FIFO, whose entries cannot be changed while offered) carries the older
  producer index and runs against the new context. The creation sequences of the
  *Integration guide* invalidate a queue that firmware no longer rings and whose services
  have ended (its work completed or flushed; a broken queue after ``TIMER_SLOTS + 16`` ticks),
  so none is on its way; the design does not enforce it. Waiting for that path to drain
  instead would make the INVAL, and the register block with it, wait for free segmenter
  slots, which can take as long as a held refill. Found by reasoning; no test provokes it.
* The doorbell mark and the progress kick bit are not readable (``QT_RESULT`` has no free
  bit).
* A doorbell of an idle queue dispatches it whatever its bucket holds (the scheduler does not
  see the bucket of a queue that is not parked); when the bucket is short the service parks
  the queue with no packet sent, and ``NOTOK_COUNT`` counts it. A queue that always has work
  is never idle between its wake-ups, so this happens only after the queue ran out of work.
* A Go-Back-N rewind or a replay between the stop and the wake-up can make the queue's next
  packet longer than the one the wake tick was computed for; that service finds no tokens again
  and counts in ``NOTOK_COUNT`` (a retry, then a park with the new tick).
* The wheel detaches its next slot only after both its retransmit and its wake-up walks ended,
  so a long wake-up walk (many queues parked for one tick, one table operation each) delays the
  retransmit timer's next slot too; past 15 ticks pending the wheel loses ticks (its chapter)
  and wake-ups come late.
* The wake-up lists are not readable through the debug window.
