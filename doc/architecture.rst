Architecture
============

Omaha-RNIC is an RDMA NIC datapath for Ethernet-attached SSD controllers: reliable connections
on one Ethernet port, between a 512-bit AXI4 memory port and a MAC client interface. This chapter
states the units, the paths between them, the ordering, flow-control and error rules, and the
configurations. *Unit interfaces* fixes the ports; each unit's microarchitecture chapter
describes its internals.

Configurations
--------------

Every size is a parameter of ``omr_top`` checked at elaboration; two thin wrappers ship.

=====================================  ================  ==============
parameter                              enclosure-100g    boot-25g
=====================================  ================  ==============
data path (AXI4, AXI4-Stream, inside)  512 bits          128 bits
port rate specified                    100 Gb/s          25 Gb/s
MAC interface peak (312.5 MHz)         160 Gb/s          40 Gb/s
reliable QPs / raw queues              16,384 / 64       64 / 4
completion queues                      1,024             16
context cache                          512 x 4-way, ROB  16 x 2-way,
                                       256               ROB 16
descriptor cache SQ cells x slots      256 x 8           8 x 4
descriptor cache RQ cells x slots      256 x 4           8 x 4
key cache / page cache / walks         128 / 256 / 4     16 / 32 / 2
AXI reads / writes outstanding         64 / 32           8 / 8
DMA read reorder buffer                16 KB             2 KB
TX buffer / RX buffer                  32 KB / 64 KB     4 KB / 8 KB
largest MTU                            4096              1024
timer wheel slots / read table         1,024 / 256       64 / 16
trace buffer                           4,096 x 128       256 x 128
=====================================  ================  ==============

Each configuration is specified for its port rate; its MAC interface (the data path width at
``mac_clk``) carries up to the peak rate, above it.

The boot-25g sizes that the requirements leave open (CQs, RQ cells, page cache, walks, writes
outstanding, timer slots, read table) are this specification's choice: the smallest that keeps
every mechanism exercised (two walks so that a walk can be pending while another completes, a
read table of 16 so that several reads overlap).

Queues: QPN 0 to ``NUM_QP - 1`` are reliable connections; raw Ethernet queues follow as queue
indices ``NUM_QP`` on. Per-queue tables have ``NUM_QP + NUM_RAW`` entries. Raw queues use the
scheduler, descriptor cache, DMA and completion paths, with no transport header, PSN or
retransmission.

Clocks and resets
-----------------

``core_clk`` (400 MHz) runs every unit; ``mac_clk`` (312.5 MHz) runs only the MAC side of the TX
and RX asynchronous FIFOs. Each has its own active-high synchronous reset. Either may be reset
while the other runs: the FIFO discards the partial frame on the side being reset and the other
side sees a clean frame boundary (a frame cut short on its way to the MAC ends with ``tuser``
set; one cut short from the MAC is dropped as truncated).

Units
-----

========================  ======  =============================================================
unit                      folder  function
========================  ======  =============================================================
register block            csr     AXI4-Lite decode, global registers, doorbells, push windows,
                                  QP commands, register buses to the unit blocks, interrupts
doorbell scheduler        sched   doorbell FIFO, active-queue bitmap, DRR over four classes,
                                  burst re-queue, freeze and single step
descriptor cache          desc    SQ and RQ cells of 64-byte blocks, threshold refill, owner tag
                                  and generation, WQE push install
WQE parser, segmenter     seg     SGE walk, per-packet commands, token bucket, window check
context cache             ctx     non-blocking QP context cache
key and translation       ktu     key and page caches, walks, checks, 4 KB split
DMA engine                dma     five weighted clients, AXI4 manager, read ROB, realignment
TX frame builder          txb     packet buffer, headers, checksums, CRC, class arbitration
RX parser and steering    rxp     store-and-forward buffer, parse, checks, dispatch, drops
responder                 resp    PSN check, placement, receive WQEs, ACK generation
requester retransmission  retx    ACK/NAK processing, unacknowledged windows, rewind
completion unit           cq      CQ contexts, CQE ordering and writes, moderation, events,
                                  the error controller
observability             obs     event counters with snapshot, debug window
common cells              common  FIFOs, asynchronous FIFO, RAM wrappers, arbiters, dynamic
                                  multi-queue, free list, CRC, checksum
========================  ======  =============================================================

Paths
-----

Requester transmit
   A doorbell write reaches the scheduler (producer index update; the queue is enqueued only if
   its active bit was clear). A dispatch reaches the segmenter, which reads the queue's context,
   then its WQE blocks from the descriptor cache (the ring base comes from the context), and
   emits per packet a header descriptor to the TX frame builder and the packet's gather pieces,
   in the same order, to the key unit. The key unit checks and translates them; the DMA engine
   gathers the payload into the TX buffer; the TX frame builder pairs header and payload by
   order, builds the frame and sends it. After a burst, at the end of work, on a full window or
   an empty token bucket, the segmenter writes back its context group and reports the new
   consumer index; the scheduler alone compares it with its producer index, so a doorbell that
   lands during service is never lost. A queue that stopped on an empty token bucket is parked
   (in no class queue) and woken by the retransmission unit's timer wheel at the tick its bucket
   holds the next packet's tokens, which the segmenter's report carries (*Doorbell scheduler*,
   Rate-limiter wake-up).

Responder receive
   The RX parser stores the frame, checks it and, after its verdict, dispatches a descriptor by
   opcode. The responder reads the context, classifies the PSN, has the key unit check and
   translate the placement, and the DMA engine scatters the payload straight from the RX buffer.
   The responder sends ACK descriptors to the TX frame builder and receive CQE requests to the
   completion unit.

Requester receive
   ACKs and NAKs go from the RX parser to requester retransmission, which retires window
   records, requests CQEs for signaled WQEs, and rewinds the segmenter on a NAK sequence.

Completion
   A CQE request carries the scatter sequence number of its message's last payload write. The
   completion unit holds it until the DMA engine's retirement pointer passes that number, then
   checks CQ space and writes the CQE. A requester Write or Send completes when its last PSN is
   acknowledged.

Ordering
--------

* Per queue: WQEs start in SQ order; packets leave in PSN order except retransmissions; context
  operations on one queue complete in issue order (the context cache keeps per-queue order).
* Per DMA client stream: read data returns in request order, whatever order AXI returns it.
* Key and translation results on the two gather streams (requester payload, read-response
  payload) leave per queue in request order and across queues as soon as they are ready, so a
  key or page walk delays only its own queue. Each frame of the two payload classes carries the
  TX buffer frame handle its sender (segmenter, read-response generator) took with the frame's
  header descriptor; the gather request, its key-unit result and the DMA payload beats carry
  it, and the TX frame builder pairs header and payload by handle. A frame starts ingress, and
  so leaves within its class, once its payload arrives and the earlier frames of its queue have
  started: frames of one queue keep their order, frames of other queues overtake a frame that
  waits for a walk. The placement streams (responder rkey and receive-SGE lkey, requester
  read-response placement) stay in client order. Sizes: *Key and translation unit* (Request
  queues) and *TX frame builder* (Frame handles).
* A CQE is written only after every payload write before it has its write response.
* ACKs and read responses never wait behind request data: whole frames are arbitrated by class,
  ACK first, then read responses, then requests; a frame is eligible only with all its payload
  in the buffer; ACKs need no buffer space; the gather client's response stream is served first.
* RX never waits on TX: an ACK descriptor carries every field it needs.
* A context write-back is ordered before any later fill of the same line.

Flow control
------------

Valid/ready between units; credits where a pipeline latency sits between request and response.
Every shared resource is reserved before the request that needs it is issued: DMA ROB space,
TX buffer space (credits from the TX frame builder: request-class credits are taken by the key
unit as a requester frame's gather leaves it for the DMA engine, or by the segmenter for a frame
without payload; response-class credits by the responder before its header descriptor), context
cache response slots (each client issues only with space for the response), RX buffer blocks (a
frame that finds none is dropped as buffer full). An error never removes an element from an
ordered stream; it marks it, so header and payload streams stay paired.

Errors
------

Access violations, retry or RNR-retry exhaustion, fatal NAKs and AXI errors on any DMA done for
a QP reach the error controller in the completion unit. It writes the QP's error group (state
ERROR and the syndrome), kicks the scheduler so the segmenter flushes the SQ from its oldest
uncompleted WQE (one CQE with the cause, flush CQEs for the rest), asks the responder to flush
the RQ, and posts an async event. Other QPs keep running. A context fill error cannot flush (the
context is unknown): the QP is reported broken by an async event. A context write-back error
leaves DRAM with an older context than the cache had, after the line has left the cache: the
QP is reported broken the same way, and the context cache answers every later fill of the
queue with a fill error until firmware's INVAL, so no unit runs on the older context (decision
below). Errors on CQE or event writes put the CQ in error and raise an async event. Every RX
drop is counted by reason and logged.

Decisions taken by this specification
-------------------------------------

* A failed context write-back is not retried and its line is not kept: the context cache
  records the queue in a broken-queue set of 8 entries (*Context cache*, Errors) and answers
  every fill of a recorded queue with a fill error, without a new error report, until an INVAL
  of the queue; firmware re-creates the QP by the sequence of the *Integration guide*
  (Re-creating a broken QP). A retry would need the write-back buffer to keep every line until
  its write response (32 lines at enclosure-100g) and would hold the queue's requests for as
  long as the error lasts; the set costs 8 queue numbers and a compare at fill issue. A write-back
  error that finds the set full is reported as before but not recorded (``QP_STATUS[1]``, sticky):
  that queue's next fill reads the older context, which is the limit of this decision.

* One fixed 32-byte transport header for every opcode (*Transport format*): parse and build
  need no opcode-dependent shifting, at a cost of up to 28 header bytes per packet.
* The segmenter requests WQE blocks only after the queue's context has returned, because a
  refill needs the SQ ring base, which is in the context. This serialises one context hit
  (a few cycles) before the descriptor lookup.
* An RQ doorbell is a masked write of ``RQ_PI`` in the context through the context cache; the
  register block is the writer of the static group.
* The register block forwards every access inside a unit's 4 KB block on that unit's register
  bus; units own their registers.
* The key unit releases its gather clients' results per queue in request order (their
  consumers pair payload and header by TX buffer frame handle) and its placement clients'
  results in client order (their consumers pair by stream position); a miss delays only its
  queue's later gather results, or that placement client's later results, while the lookups of
  all clients continue and up to ``KTU_WALKS`` walks are in flight.
* A requester frame's TX buffer credits are taken by the key unit as the frame's first gather
  request leaves it for the DMA engine, not by the segmenter before the header descriptor
  (*Key and translation unit*, TX buffer credits). The space is still reserved before the
  request that writes it, the DMA gather; a packet that waits for a key or page walk holds
  none, so the other queues' frames keep the whole buffer (a 4 KB frame takes 66 of the 384
  request blocks at enclosure-100g: four walking frames holding theirs would leave the other
  queues room for one such frame at a time). The header descriptor waits in the TX frame builder's table at its frame handle,
  which needs no buffer space. A frame without payload has no gather; the segmenter takes its
  two blocks with its header, and only while the counter keeps the largest frame's blocks
  beside them, since such a frame waits in the TX frame builder for the earlier frames of its
  queue and must not hold the blocks one of them needs at the key unit. Weighed and not
  chosen: a key probe before the credits (the segmenter asks the key unit whether the packet's
  keys and pages hit, takes credits only on a hit, and on a miss stops the queue's service
  with a park until the walk's fill lands). It would also keep the walking queue's frame
  handles and key-unit request entries free, but it adds a lookup per packet to the key
  unit's one-per-cycle pipeline, a park reason and a fill wake-up in the scheduler, a merge of
  misses to one key in the key unit (without it every probe of a parked queue walks again),
  and a held walk when a probed key is evicted before the gather. The limit of this
  decision: a walking packet, and the packets its queue sends behind it during the walk,
  still hold their frame handles and request entries (64 each at enclosure-100g), and the
  read-response generator still takes response-class credits before its header, so a walk
  on the read-response gather holds them.
* A queue that walks is stopped by the segmenter, not by the key unit: the key unit keeps a
  walk flag per gather request entry and answers the segmenter's question about its active
  queue, and the segmenter ends that queue's service before its next first copy (re-queued,
  like a window-record-room stop). The gather stream from the segmenter is one in-order
  channel, so the key unit could refuse one queue's requests only by refusing all. What a
  walking queue still holds is what it emitted before its first miss was known, about 19
  single-piece packets (*Key and translation unit*, Walking queues); the stopped queue is
  re-dispatched and stops again until its walk ends (a retry through the scheduler, the
  cost weighed against a park with a fill wake-up, above).
