Context cache
=============

``omr_ctx`` (``rtl/ctx``, file list ``rtl/ctx/ctx.f``) caches the 128-byte QP context lines
held in DRAM at ``cfg_ctx_base + qid*128``. Its ports are those of the *Unit interfaces*
chapter, section Context cache, with the DMA read and write client ports of section DMA client
ports. This chapter describes the microarchitecture: stages, structures and their sizes,
hazards, the ordering argument, the write-back and fill race, errors, events and the measured
throughput and latency.

The design follows the non-blocking resource access of *JingZhao: A Framework for Rapid NIC
Prototyping in the Domain-Specific-Network Era*, section 4.1.1 (Resource Subsystem): lookup
results go to a hit FIFO or to the fill path, waiting requests sit in per-QP logical queues of
a dynamic multi-queue (the same paper, Appendix A; the common cell ``omr_dmq``), and a miss
blocks only its own QP. Requests that cannot be decided yet park in one logical queue per set
of a second ``omr_dmq``, so one set's conflicts hold only that set.

.. contents::
   :local:

Modules
-------

==================  ===========================================================================
module              function
==================  ===========================================================================
``omr_ctx``         top: ports, submodules, ``omr_dmq``, error report and event registers
``omr_ctx_arb``     arbitration stage A: parked heads, restarts and the six clients (round-robin)
``omr_ctx_rob``     reorder buffer: one entry per request in flight, write payload storage
``omr_ctx_lookup``  decision stage U: all lookup decisions, line and tag updates, dmq enqueue
``omr_ctx_tag``     tag RAM (read in A, written in U) with the bypass of its last write
``omr_ctx_way``     tag compare per way, hit, pending, victim (NRU) and restart way selection
``omr_ctx_lines``   per-line state flops and the restart requests of waiting sets
``omr_ctx_park``    per-set queues of parked requests, park records, re-try of set heads
``omr_ctx_exec``    execute stages E1/E2: hit FIFO, data array, forwarding, merge, responses
``omr_ctx_fill``    miss FIFO, DMA read, line assembly, drain of a filled line's queue
``omr_ctx_wb``      write-back table, evicted line buffer, DMA write, write completions
==================  ===========================================================================

Structures and sizes
--------------------

``SETS = CTX_ENTRIES / CTX_WAYS``; the set of a qid is its low ``log2(SETS)`` bits, the tag
the remaining ``QID_W - log2(SETS)`` bits.

=========================  ==================================  ==========  ========
structure                  implementation                      enclosure   boot
=========================  ==================================  ==========  ========
sets x ways                                                    128 x 4     8 x 2
tag array                  ``omr_ram_1r1w``, one lane per way  128 x 32 b  8 x 8 b
line state                 flops: state (2 b), dirty, write-   512 x 5 b   16 x 5 b
                           back wait, NRU bit; reset clears
restart pointer            flops, one per set                  128 x 2 b   8 x 1 b
data array                 ``omr_ram_1r1w``, one bank per      4 x 128 x   2 x 8 x
                           way                                 1024 b      1024 b
forwarding register        flops: the line E2 wrote last       1024 b      1024 b
reorder buffer (ROB)       two ``omr_ram_1rw`` banks of        2 x 128 x   2 x 8 x
                           payload (1024 b data, 128 b mask),  1152 b      1152 b
                           one ``omr_free_list`` per bank
logical queues             ``omr_dmq``, one queue per line     512 q, 256  16 q, 16
                                                               slots       slots
hit FIFO                   ``omr_sync_fifo``                   4 x 84 b    4 x 59 b
drain FIFO                 ``omr_sync_fifo``                   6 x 20 b    6 x 16 b
miss FIFO                  ``omr_sync_fifo`` (address, qid,    4 x 65 b    4 x 56 b
                           way)
fill FIFO                  ``omr_ram_fifo`` above 16 sets,     128 x 17 b  8 x 8 b
                           else ``omr_sync_fifo``
fill assembly, drain line  flops                               2 x 1024 b  2 x 1024 b
write-back table           flops, FIFO with qid compare        32          8
evicted line buffer        ``omr_ram_1r1w`` ring (address,     2 x 1072 b  2 x 1072 b
                           line), read at its next head in
                           every cycle
parked requests            ``omr_dmq``, one queue per set      128 q, 256  8 q, 16
                           (qid tag, op, client, tag, ROB      slots x     slots x
                           index)                              30 b        22 b
park records               ``omr_ram_1r1w``, one per set       128 x 82 b  8 x 26 b
                           (count, overflow, one tracked qid
                           per way with its count)
park flags                 flops per set: non-empty, wake,     3 x 128 b   3 x 8 b
                           head in flight
candidate FIFO             ``omr_sync_fifo`` of peeked heads   4 x 37 b    4 x 25 b
=========================  ==================================  ==========  ========

With ``OMR_ASAP7`` each data array bank is 16 ``fakeregfile_128x64`` macros at enclosure-100g
(one row of 128 sets, 16 columns of 64 bits: 64 macros for the four ways) and 16
``fakeregfile_64x64`` at boot-25g (8 of 64 words used); the park records at enclosure-100g are
two ``fakeregfile_128x64`` columns; the smaller arrays stay flops (*Common cells* chapter,
two-port RAM wrapper). The data array banks and the ROB banks are built without the wrappers'
hold register (``HOLD = 0``): their read data is defined only in the cycle after the read, which
is E2, and E2 never stalls; only an operation that read a line or a payload in E1 uses it. The
evicted line buffer is a ring of ``WBQ_D`` (2) lines in a two-port RAM (``fakeregfile`` macros
with ``OMR_ASAP7``), read in every cycle at the head the next cycle will have, so the head line
is on the RAM's output without a register; a line pushed in one cycle is offered on the DMA
write channel two cycles later (one more than the flop FIFO it replaces), which delays only the
write-back, never a response.

The logical queues are named by cache line, not by qid: every qid with waiting requests owns a
line in WAIT or FILL state (below), and a line's queue is empty whenever the line is VALID or
INV, so the line index names the QP's queue one to one while it has waiting requests. This
keeps the ``omr_dmq`` head and tail tables at ``CTX_ENTRIES`` entries instead of
``2^QID_W``.

The ROB holds every request from its acceptance to its response (all operations but DBG_WAY,
which reads no payload and takes no entry): its write payload, and through its index the
request's place in the hit FIFO, a logical queue or a set's park queue. Up to ``CTX_ROB - 1``
requests are in flight (an allocation needs a free entry in each bank). The response data is
not stored in the ROB: it is produced in E2 from the line, which the ordering below keeps
unchanged until the request executes.

Line states
-----------

=========  ===================================================================================
state      meaning
=========  ===================================================================================
INV        free; may be allocated
VALID      holds the qid's line; hits execute from the data array; may be replaced
WAIT       allocated to a qid that missed; its fill has not started because the set has a
           fill in flight, a WAIT line of the set goes first, or (write-back wait bit) the
           qid's write-back has no write response yet. Requests of the qid queue on the line.
FILL       the set's one fill is in flight or its queue is being drained. Requests queue on it.
=========  ===================================================================================

Only the decision stage moves a line out of INV, VALID or WAIT; only the drain end (FILL to
VALID, or to INV after a fill error) moves it out of FILL; a write completion only clears the
write-back wait bit of a WAIT line. These three never target one line in one cycle (asserted
by the checker), so the per-line flops need no priority between them.

Pipeline
--------

For a request accepted in cycle t (valid and ready high in t):

====  ========  =================================================================================
cyc.  stage     work
====  ========  =================================================================================
t     A         grant (clients round-robin; a parked head, then a restart, in a slot no client
                is eligible for or after 15 refused cycles); ROB entry
                allocated and the payload written; tag RAM and park record RAM read of the set
t+1   U         tag compare, line state read from flops, park record of the set, decision,
                line/tag/NRU and park record update; hit FIFO push, park push, write-back
                table allocation; dmq enqueue registered
t+2   E1        hit FIFO or drain FIFO head selected; data bank read port; ROB payload read
t+3   E2        line from the bank, the forwarding register or the drain line register; merge;
                bank write port (WRITE, INSTALL); evicted line to the write-back buffer; fill
                request to the miss FIFO; ROB entry freed; response register loaded
t+4             response valid on ``m_<client>_rsp_*``
====  ========  =================================================================================

A hit is answered 4 cycles after its acceptance when the hit FIFO is empty; the requirement of
at most 8 is met. U never stalls: the arbitration stage accepts a request only while every
resource U may consume has room for the request in U and the new one (a hit FIFO entry, a
write-back table entry, four dmq slots, and the reset sweeps of both ``omr_dmq`` finished);
these conditions come from registered counts. Parking needs no reservation: its queues have a
slot for every ROB entry, and a parked request holds its ROB entry.

Decisions in U, per operation (``hit``: a VALID line of the qid; ``pending``: a WAIT or FILL
line of the qid; ``parked``: an older request of the qid is parked, which takes precedence over
everything else; an allocation also parks while its set has parked requests, below):

=========  =====================================  ===========================================
op         hit / pending                          neither
=========  =====================================  ===========================================
READ       execute / enqueue on the line (merge)  allocate a victim, enqueue on it; FILL if
WRITE                                             the set's fill slot is free, else WAIT;
                                                  park if no way can be replaced
INSTALL    write the line / park                  allocate, write the line VALID and dirty;
                                                  park if the qid has a write-back in flight
FLUSH      clean: invalidate and respond; dirty:  respond; park if the qid has a write-back
           invalidate, write back, park / park    in flight
INVAL      invalidate and respond / park          respond
DBG_WAY    read the way ``{set, way}``            the same, whatever the way holds; no state
                                                  change
=========  =====================================  ===========================================

A replaced VALID victim that is dirty is written back: U allocates its write-back table entry
and the hit FIFO entry carries an eviction, which reads the victim in E1 and pushes it to the
write-back buffer in E2. Victim choice: an INV way (searched from the way numbered by the low
set bits, so that a cache that is not full spreads its lines over all banks), else the first
VALID way whose NRU bit is clear, else the first VALID way; WAIT and FILL lines are never
replaced. NRU: a hit or an allocation sets the way's bit; when all bits of the set would be
set, only this way's stays set. DBG_WAY does not touch the NRU bits. Undefined operation codes
(6, 7) get a response with zero data.

Fill and drain
--------------

A fill starts when U allocates a line in FILL state, or when a restart reaches U. The fill's
hit FIFO entry pushes the request into the miss FIFO in E2, after any eviction of the same
line, so the DMA read is issued only after the victim was read. The fill FIFO keeps the qid
and way of every accepted read (data returns in request order); the DMA read tag is the set.
``ceil(128/(DATA_W/8))`` beats are assembled into one line (a beat with ``s_dma_rd_err`` marks
the fill failed).

The drain loads the assembled line into the line register of the execute stage and dequeues
the line's queue in ``omr_dmq`` (latency 2), one request per cycle ahead of the results and
within the room of the drain FIFO. Drained READ and WRITE requests share E1 with the hit FIFO
(alternating when both are ready) and execute on the line register. The drain ends when the
last dequeue result said empty, no dequeue is in flight, the drain FIFO is empty and no request
was enqueued on the line since the last dequeue was issued: a dequeue sees enqueues made before
its issue cycle, so an enqueue in the issue cycle or a decision in it or later sets a flag that
makes the drain dequeue again. At its end the line becomes VALID (dirty if a WRITE was
drained) in the same cycle, so the next lookup hits, and the line register is written to its
bank in the next cycle (the fin write); E1 does not use that bank while the fin write is
pending, and the fin write yields only to an E2 write, so it waits one cycle at most. The next
drain may load the line register in the cycle of the fin write.

Restarts: a set whose fill slot is free and which has a WAIT line without write-back wait is
flagged in a registered vector; a round-robin arbiter over the sets injects a restart into the
arbitration stage (at most every third cycle). U re-checks the set (a stale restart does
nothing) and starts the first startable WAIT way at or after the set's restart pointer, which
then moves past it, so a WAIT line waits for at most ``CTX_WAYS - 1`` other fills of its set.
A new miss of a set with a startable WAIT line waits too, so it cannot take the fill slot first.

Write-back and the fill race
----------------------------

The write-back table holds every write-back from its allocation in U until its write
completion. Allocation order, hit FIFO order, write request order and completion order are the
same, so the table is a FIFO and the write tag is its entry index. At most one write-back per
qid is in flight: a line is written back only from VALID, and a qid becomes VALID again only
through a fill or an INSTALL, which both wait for its write-back to complete.

A miss whose qid is in the table allocates its line in WAIT with the write-back wait bit set
and registers the line with the table entry; the completion clears the bit, and the fill (a
restart) reads DRAM only after the write response. The compare excludes the entry whose
completion arrives in the same cycle, so a miss in that cycle goes straight to FILL instead of
waiting for a completion that has already happened. INSTALL and FLUSH park while the qid has a
write-back in flight; a dirty FLUSH invalidates the line, allocates the write-back and parks
until its completion, so its response follows the write response. Reads never come from stale
DRAM, and the DRAM model of the unit testbench checks it (no read of a qid while a write of it
is outstanding).

Parking
-------

A request parks when its set has no replaceable way, when an INSTALL, FLUSH or INVAL meets a
pending line, when an INSTALL or FLUSH meets a write-back in flight, after a dirty FLUSH, when
an older request of its qid is parked, and when it would allocate a line in a set that has
parked requests (so the next freed way goes to the oldest of them). It waits in the logical
queue of its set in ``omr_ctx_park``'s ``omr_dmq`` (``NUM_Q`` = sets, ``DEPTH`` = ``CTX_ROB``,
an element of qid tag, operation, client, tag and ROB index). All requests of a qid fall in
one set, so the queue keeps their order.

Park records. U must know, for the request in it, whether an older request of its qid is
parked. Each set has a record: the number of its parked requests, an overflow bit, and
``CTX_WAYS`` slots of (qid tag, count) for the distinct qids parked in it. A push counts the
request in its qid's slot (taking a free slot for a new qid; with none free the overflow bit
is set); a pop of a head takes it out; the last pop clears the record. While the overflow bit
is set every request of the set counts as matching, which keeps the order at the cost of
parking requests of other qids of that set until the set's queue is empty. The records are a
``omr_ram_1r1w`` read in A at the request's set with the tag RAM and written in U; the write
of the previous cycle is bypassed, and a flop per set marks it non-empty, so a record is taken
as zero while its flag is clear and the RAM needs no reset sweep.

Re-try. A set's head is re-tried after a wake of that set: a drain of one of its lines ended
(a way may be free, a pending line is VALID), a write-back of one of its qids completed, or its
previous head left. A wake is kept while the set has parked requests and its head is not in
flight; a wake that arrives while the head is in flight causes one more try. A round-robin
arbiter over the woken sets peeks the head of one set per cycle (``omr_dmq`` peek, 2 cycles)
into the candidate FIFO, from which the arbitration stage takes it as an internal request; a
peek result is offered in its own cycle while the FIFO is empty. U pops the head (decided: the
park record is updated, the queue is dequeued from a register in the next cycle, ahead of any
peek) or leaves it parked. One head per set is in flight, heads of different sets together, up
to the four of the candidate FIFO and those in A and U. The head ignores the match and busy
flags of its own set, being its oldest parked request.

A head that waits for a way keeps the set's next free way: new allocations of the set park
behind it while the set has parked requests, and the way freed by a drain end is offered to
the head first (the wake of the drain end). Hits and merges of other qids of the set are not
held, unless the set's record overflowed.

A pop wakes the set again, so a chain of parked requests on one set leaves at one request about
every five cycles (pop in U, dequeue, peek, offer, grant, U); sets work in parallel, one peek or
dequeue per cycle in all.

Ordering argument
-----------------

Responses for one qid leave in acceptance order:

* One request per cycle passes A and U in order. Every decision for a qid is taken in U in that
  order.
* While a qid has a parked request, every later request of the qid parks behind it in the same
  set's queue (the park record matches it, or the set overflowed and everything of the set
  parks), and only the head of a set is re-tried, one at a time, so no later request is
  decided first.
* While a qid has a pending line, READ and WRITE enqueue on it in order and the others park;
  the queue drains in order, and the line becomes VALID (so later requests hit) only in the
  cycle its drain ends, after every queued request left the drain FIFO.
* Hits go through the hit FIFO in decision order. A later fill of the same qid (after its line
  was replaced or invalidated) is requested from E2 of a hit FIFO entry behind every earlier
  hit of the qid, so the drain of that fill, and its responses, come after those hits; every
  hit reads the writes of the hits before it, from the bank or the forwarding register
  (Hazards).
* The execute stage produces one response per cycle from its response register.

Other qids are not held: a miss waits in its line's queue, a parked request in its set's queue,
and hits of other qids pass both (a set's queue orders only its parked requests among
themselves, and other sets' queues not at all).

Hazards
-------

* Tag RAM and park record RAM: U writes the set of its request in the cycle A reads the next
  request's set; the write of the previous cycle is bypassed into U.
* Data array (one ``omr_ram_1r1w`` bank per way): an E1 read and an E2 write use different
  ports, so hits of one way need no stall. A read of the line that E2 writes in the same cycle
  returns the old word (the wrapper's rule); E1 flags it, and E2 takes the line from the
  forwarding register, which holds the line of the last E2 write. A read in the cycle after a
  write sees the bank's new word. So a WRITE followed by any operation on the same line, back
  to back, reads the newest data.
* Write port, one per bank, two writers: the E2 write of a WRITE or INSTALL hit, and the fin
  write of a drained line. The E2 write always wins. The fin write takes the port in the first
  cycle in which E2 does not write its bank; while it waits, E1 holds back operations that
  would write that bank, so it waits one cycle at most. E1 also holds back a read of the fin
  line until the fin write is done (the bank still holds the line as before the drain). These
  holds occur only in the one or two cycles after a drain ends; a hit is never starved. The
  fill and the drain write no bank otherwise: the fill assembles the line in a register, the
  drain updates the drain line register.
* ROB banks (single-port): the payload write of a new WRITE or INSTALL goes to the bank E1
  does not read in that cycle; other allocations take the emptier bank.
* A line being replaced keeps its data until its eviction and every earlier hit executed: both
  are ahead of the fill request in the hit FIFO.

Errors
------

A fill with ``s_dma_rd_err`` on any beat completes every request queued on the line with
``m_<client>_rsp_err`` and zero data (the payloads of queued WRITEs are dropped), leaves the line
INV, and reports ``OMR_ERR_CTX_FILL`` for the qid when its drain starts. A write completion
with ``s_dma_wrc_err`` reports ``OMR_ERR_CTX_WB`` for the qid of that write-back; the line is
already gone from the cache and DRAM keeps its old value; the FLUSH that caused it, if any,
still answers without ``rsp_err`` (the interface defines ``rsp_err`` for fill errors only).

Broken-queue set (``omr_ctx_brk``, ``BRK_N`` entries: 8 in both shipped configurations, set by
``omr_top``). A write completion with ``s_dma_wrc_err`` also records its qid in the set (a qid
already there is not recorded twice). Every fill whose read is issued while its qid is in the
set drains as a fill error: every request queued on the line gets ``rsp_err`` and zero data and
the line is left INV, as above, but no ``OMR_ERR_CTX_FILL`` is reported (the queue was reported
by its write-back error; event bit 11 counts such fills). The fill's DMA read is still issued
and its data discarded. So no client runs on the older context that DRAM holds. An INVAL of the
qid, when it is decided (not while it waits parked behind a pending line), removes the qid
from the set; an INVAL and a write-back error of one qid in the same cycle leave it recorded.
INSTALL (which no client issues) does not remove it. A write-back error that finds all entries
valid reports ``OMR_ERR_CTX_WB`` as always, is not recorded, and sets the sticky overflow flag
(``brk_ovf``, ``QP_STATUS[1]`` in the *Register map*; reset clears it): the next fill of that
queue reads the older context from DRAM, the behaviour without the set. ``brk_cnt`` gives the
number of recorded queues (``QP_STATUS[13:8]``). The set is flops: ``BRK_N`` qid compares
against the qid at the head of the miss FIFO, in the cycle its read is issued. A qid enters the
set in the cycle after its write completion, before the fill of any request that waited for that
write-back can be issued (the WAIT line's restart passes the arbiter and the decision stage
first). ``BRK_N = 0`` builds no set; the context cache unit testbench runs with it (its
scoreboard predates the set and expects later fills of a queue to succeed), so the set is run
only by the top-level tests ``rc_err_ctx_wb_*``.
``m_err_code`` carries the low four bits of the 8-bit codes (0xC and 0xD). The report is a
one-cycle pulse; a write-back error and a fill error never meet, since the drain of a failed
fill does not start in a cycle that reports a write-back error.

Events
------

``ev_pulse`` bits, registered (one cycle after the event):

===  ===============  ============================================================================
bit  name             meaning
===  ===============  ============================================================================
0    HIT              a READ, WRITE or INSTALL found its line VALID
1    MISS             a READ or WRITE allocated a line (one fill follows)
2    MERGE            a READ or WRITE was queued on its qid's pending line (no second fill)
3    EVICT            an allocation replaced a VALID line
4    WRITE_BACK       a write-back request was accepted by the DMA write client
5    SET_WAIT         a miss allocated a WAIT line for its set's fill slot, or parked because its
                      set had no replaceable way (counted at every try)
6    FILL_ERR         a fill error was reported
7    WB_ERR           a write-back error was reported
8    DEBUG_READ       a DBG_WAY read was executed
9    PARK             a request was parked or re-parked in its set's queue
10   WB_WAIT          a miss allocated a WAIT line for its qid's write-back
11   BROKEN_FILL      a fill of a queue in the broken-queue set drained as a fill error
===  ===============  ============================================================================

Bits 12 to 15 are zero. The names are to be listed as ``OMR_EV_CTX_*`` in the shared
definitions header.

Debug reads
-----------

DBG_WAY returns the data bank content of ``{set, way}`` and ``m_<client>_rsp_info``:

=======  ========================================================================
bits     meaning
=======  ========================================================================
15       valid: the way is VALID
14       dirty
13       waiting: the way is WAIT or FILL (its data is not yet the owner's)
12:0     owner tag, the qid bits above the set index; owner qid = tag x SETS + set
=======  ========================================================================

The *Unit interfaces* chapter names the fields (valid, dirty, owner qid) but gives no layout,
and a 15-bit qid with two flags does not fit its 16 bits; this layout stands until that chapter
fixes one.

The debug port is a client of the same arbiter. A DBG_WAY needs only a hit FIFO entry (no ROB,
write-back or dmq space). Internal requests (parked heads, restarts) take a slot in which no
client is eligible; while clients are eligible, an internal request waits until it has been
refused for ``INT_AGE`` = 15 cycles and then takes the next slot (the age counter clears when
an internal request is granted or none waits, also when the hit FIFO or write-back space
withdraws it). So re-tries and restarts, decidable or not, delay new client requests by at
most one slot in 16 while clients are eligible, and a set with parked misses takes no lookup
slots from the hits of other sets beyond that bound. The clients are served round-robin, so a
client that stays eligible is granted within 7 cycles (at most five other clients and one
internal grant before it; ``omr_ctx_arb_chk`` asserts it, with the age rule and the grant at
the age bound). Cycles in which no hit FIFO entry is free extend this; they occur only while
E1 waits: for a fin write (one or two cycles after a drain end), or while an eviction or a fill
waits for the DMA write data or read request channel. The cost of the bound is borne by the
internal requests: a restart, and so a fill, may start up to 15 cycles later, and a chain of
parked requests drains more slowly while clients are busy (Limits of this design).

Reset
-----

Every control flop is reset and every line is INV; no RAM content is relied on (a park record
is read only while its set's non-empty flag is set). Requests are accepted once the ROB free
lists (``CTX_ROB/2`` cycles) and the sweeps of both ``omr_dmq`` are done (line queues:
``NUM_Q`` = ``CTX_ENTRIES`` and ``DEPTH`` = ``CTX_ROB`` cycles, the longer of the two; park
queues: the sets and ``CTX_ROB``): 512 cycles at enclosure-100g, 16 at boot-25g. DBG_WAY is
accepted earlier.

Throughput and latency
----------------------

The requirement is one lookup per cycle sustained on every hit sequence, a hit latency of at
most 8 cycles, and up to ``CTX_ROB`` misses in flight with a 200-cycle memory latency.
Measured by ``make test TESTS='ctx_*'`` (tests of ``dv/unit/ctx/tests.txt``, the *Context
cache unit testbench* chapter), at both configurations:

====================================  ================  ================  ======================
figure                                enclosure-100g    boot-25g          test
====================================  ================  ================  ======================
lookups per cycle, READ hits, six     1.0000            1.0000            ``ctx_all_hit_rd_*``
clients
lookups per cycle, hits with 40 %     1.0000            1.0000            ``ctx_all_hit_enc``,
WRITE, six clients                                                        ``ctx_all_hit_boot``
hit latency, acceptance to response,  4 / 4.0 / 4       4 / 4.0 / 4       ``ctx_all_hit_*``
all hits (min / mean / max)
miss latency, 200-cycle memory, one   214               220               ``ctx_miss_lat_*``
at a time
lookups per cycle, misses over 1,024  0.2682            0.0362            ``ctx_miss_tput_*``
(enclosure) or 32 (boot) qids,
200-cycle memory, client credit 96
latency of hits in other sets during  4 / 4.0 / 9       4 / 4.0 / 5       ``ctx_set_conflict_*``
set conflicts (min / mean / max)
hit clients' lookups per cycle on     0.5589 / 0.5471   0.5704 / 0.5655   ``ctx_conflict_hit_*``
other sets, alone / while a quarter
of the sets hold parked misses
(required: within 0.02 of alone)
lookups per cycle, 1,024 (enclosure)  0.2757 / 0.0001   0.0442 / 1.0000   ``ctx_q1024_*``
or 32 (boot) queues over the
entries, 200-cycle memory / fraction
of cycles some client is refused
====================================  ================  ================  ======================

Per-cycle argument: A accepts one request per cycle while the registered resource conditions
hold; U decides one per cycle and never stalls; E1 takes one per cycle unless a fin write holds
it (one or two cycles after a drain end, only for operations of the fin line or writes of its
bank) or a full write-back buffer or miss FIFO holds an eviction or a fill, and drained
requests share E1 with hits. Reads and writes of the data array use separate ports and
back-to-back operations on one line forward from the write stage, so READ, WRITE and INSTALL
hits run at one per cycle in any order of ways and lines.

Misses: fills are limited to one per set in flight (128 and 8), and one drain runs at a time,
taking about ``n + 4`` cycles for a line with ``n`` queued requests, with the next drain
starting one or two cycles after the previous one ends. ``CTX_ROB - 1`` requests (255 and 15)
can wait for fills or in park queues; ``ctx_miss_tput`` prints the rate under the clients'
credit. That test keeps up to 96 requests outstanding, and its rate is that credit over the
mean latency of its requests (about 360 cycles at enclosure-100g): the miss latency, not the
cache's acceptance, sets it. ``ctx_q1024_enc`` is bounded the same way: its 0.2757 lookups per
cycle equal its outstanding requests over the mean latency of its responses, and a client is
refused on 4 of 61,670 cycles, so the arbitration stage does not limit it. At boot-25g
(``ctx_q1024_boot``, 32 queues over 16 entries) some client is refused on every cycle; by
reasoning, not probed: the clients' credit of 96 exceeds the 16-entry ROB, which stays full of
waiting requests, so the ROB over the miss latency sets the rate there.

In ``ctx_conflict_hit_enc`` the hit clients lose 0.0118 lookups per cycle to the misses'
traffic: the miss clients' own new lookups (0.115 per cycle, each parks or merges) share the
round-robin with them, and the internal requests of the parked sets take their bounded share.
Before the age bound, internal requests could take every other slot while a client was
eligible; the hit clients then got 0.5203 lookups per cycle (restarts of the waiting sets took
most of those slots; re-tried heads a tenth of them).

Top-level figures
-----------------

* 1,024 QPs over 512 entries (Architecture decisions, Targets and their measurement):
  ``make test TESTS='rc_ctx_1024_enc'`` (enclosure-100g, 200-cycle memory read and write
  latency, both MACs paced at 100 Gb/s, 4 KB Writes of one packet each, WQEs in DRAM). The
  all-hit reference runs in the same simulation first: 64 QPs warmed by one small Write each,
  then two 4 KB Writes each; its window had 0 context misses (required) and 30.519 payload
  bytes per core_clk cycle. Then 1,024 QPs, one 4 KB Write each, all doorbells rung together:
  30.520 bytes per cycle with 1,661 context misses over 819 frames in the window (both
  instances: the requester's READ at dispatch, the responder's and the ACK's), ratio 1.0000
  (target at least 0.90, met). Both phases run at the paced MAC's rate, so the figure shows the
  misses hidden behind the port rate; it does not show how much margin is left below it. The
  test runs about five minutes on a loaded build host (2 x 1,024 QPs created through AXI4-Lite
  and 1,024 frames at the port rate), not the few tens of seconds wanted for CI.
* Write-back racing a new miss on the same QP (requirements' corner case): ``make test
  TESTS='rc_ctx_wb_race_boot'`` (boot-25g, two ways): three QPs of one set, the victim's write
  response delayed by 1,500 cycles in A's memory; 53 misses waited for their QP's write-back
  (event 10, both instances) in 12 rounds, with every packet's PSN and payload checked by the
  scoreboard and the victim's NPSN read back at the end.

Area at boot-25g
----------------

``make synth-unit UNIT=omr_ctx SYN_CONFIG=boot`` (the unit alone with the parameters
``omr_top`` gives it): 83,129 standard cells, 13,992 flops, 42 macros on main's RTL (revision
c6b1b99), 57,873 cells, 7,495 flops, 59 macros at revision c7d933e, under the architecture's
60,000 per unit (Timing, Area). Worst core_clk setup slack at the slow corner with ideal clocks:
+929.4 ps before, +750.7 ps after (E2's drain flag through E1's selection to the ROB macros'
enables). What differs: the hold registers of the data array and ROB banks (Structures and
sizes), the evicted line buffer in RAM, and one 1,024-bit response line at the unit's outputs
(``m_rsp_data``, *Unit interfaces* chapter) in place of six copies. The *Synthesis*
chapter (Area at boot-25g) has the runs.

Limits of this design
---------------------

* A chain of parked requests on one set leaves at about one request every five cycles while
  the clients leave slots free, and at one every 20 cycles or so while clients are eligible on
  every cycle (each re-try waits for the 15-cycle age bound of the arbitration stage); a qid
  that many clients address while it has parked requests waits behind that chain. No test
  measures this rate by itself; the mean latency of responses without a fill of their own
  (``hit_latency_cycles``, which counts parked requests) rose with the age bound, for example
  from 25.5 to 38.1 cycles in ``ctx_q1024_enc`` and from 12.1 to 27.9 in ``ctx_storm_enc``.
* A set whose park record overflows (more distinct parked qids than ways) parks every new
  request of that set, hits included, until its park queue is empty.
* A miss of another qid that would allocate in a set with parked requests parks behind them,
  also when they wait for something other than a way (a pending fill of their own qid, a
  write-back): the record does not keep the park reasons.
* INSTALL, FLUSH and INVAL of a qid with a pending fill park until the fill has drained.
* One drain at a time: a fill of the 512-bit configuration can arrive every two cycles, a drain
  of one request takes about six.
* FLUSH and INVAL responses carry zero data.
* More than ``BRK_N`` (8) queues broken by write-back errors and not yet invalidated: the ninth
  is not recorded (``QP_STATUS[1]``) and its next fill reads the older context from DRAM
  (Errors, Broken-queue set). No test fills the set.
* The broken-queue set is not run by the unit testbench (``BRK_N = 0`` there); its behaviour
  is run only at the top level (``rc_err_ctx_wb_*``, one broken queue).
* Timing at 400 MHz has not been checked by synthesis for this unit; the decision stage (a
  128-to-1 state read, the tag and park record compares, the decision and the per-line and
  park record updates) is its longest path, and E2 (a data array read, the forwarding and way
  multiplexers, the byte merge into the bank write data) the next.

Checkers
--------

``dv/checkers/omr_ctx_chk.sv`` (ports: ready only with valid, one acceptance and one response
per cycle, no response without an outstanding request, DMA requests and write data held with
stable payload, length 128, address ``cfg_ctx_base`` plus whole lines, write data after its
request and ``ceil(128/KEEP_W)`` beats, error codes, dmq enqueue always taken, dequeue result
for the drained line), ``omr_ctx_arb_chk.sv`` (one-hot grant to eligible clients, one source,
an internal grant while a client is eligible only at the age bound, the grant at the age
bound, 7-cycle client bound), ``omr_ctx_rob_chk.sv``
(allocation only of free entries and only with both banks offering one, no free of a free
entry, no payload read of a free entry, write and read in different banks),
``omr_ctx_lookup_chk.sv`` (one decision per request, one line per qid in a set, one fill per
set, no update of a FILL line, drain end on a FILL line, write-back wait cleared on a waiting
line, restart only in a set without a fill, enqueue only on a pending line),
``omr_ctx_brk_chk.sv`` (a qid is recorded at most once, the count matches the valid
entries, a recorded qid leaves only by an INVAL, the overflow flag only when the set is full,
a query hit only for a recorded qid), ``omr_ctx_park_chk.sv`` (its own model of the per-set park queues: an offered or popped head
is the oldest parked request of its set; match set whenever an older request of the qid is
parked, and only then unless the set overflowed; busy exactly when the set has parked
requests; push only with a free slot, pop and re-park only of a head, the pop's dequeue
accepted when issued, no peek of an empty queue, no candidate FIFO overflow),
``omr_ctx_exec_chk.sv`` (one source, one write per bank per cycle, no read of the fin line
before its fin write, every line E2 reads equal to a shadow copy of the data array kept from
the write ports, which catches a missing forward; no FIFO or buffer overflow, no load of the
line register during a drained WRITE, fin write within two cycles) and ``omr_ctx_fill_chk.sv``
/ ``omr_ctx_wb_chk.sv`` (read beats with a fill in flight, tag and last flag, no FIFO
overflow, dequeue results only in flight; write-back table overflow, completion tag, one
write-back per qid, waiter on a live entry). They are compiled into the top-level bench
(``dv/tb/omr_tb_chk.f``); the unit bench's file list does not name them, so the ``ctx_*``
tests run without them. All of them passed with the 38 ``ctx_*`` tests compiled with them in
a local build (a file list of the unit bench plus these checkers, not committed).
