Test plan
=========

Tests are written from this specification by engineers who did not design the unit under test;
expected values come from the transaction-level reference model, an independent model in the
testbench, or Python's scapy and zlib, never from the RTL. Every test is self-checking, runs on
a fixed seed with random initial state and assertions on, and has a cycle watchdog. The list of
tests that CI runs is ``dv/tests.txt`` with ``dv/unit/*/tests.txt``; tests that fail and stay in
the suite are listed with their reason in ``dv/known_failing.txt`` and in the README's
known-issues list. This chapter says what is planned; the README says what exists and passes.

Levels
------

Unit tests
   The common cells, the context cache and the DMA engine (the hardest units) have their own
   testbenches under ``dv/unit``. The TX frame builder's checksums and CRC are checked against an
   independent model in a unit test.

Top-level tests
   Two instances joined by the link model (``dv/tb``), each with its AXI4 memory model, driven by
   the firmware agent; the scoreboard checks both memories and every CQE against the reference
   model. Both configurations.

Features, tests and cover points
--------------------------------

=====================================  =====================================  ======================================
feature                                tests                                  cover points
=====================================  =====================================  ======================================
AXI4-Lite decode, undefined addresses  top: register access                   every region, SLVERR, back-to-back
Doorbells, coalescing                  top: write, many QPs                   coalesced doorbell, FIFO full
DRR, burst re-queue, freeze and step   top: class mix                         each class served, burst end
Descriptor cells, refill, push         top: write with and without push       hit, miss, stale refill, push drop
Segmentation, SGE walk, MTU            top: write and send, sizes and SGEs    opcode x MTU x SGE count
Token bucket                           top: rate-limited QP                   out-of-tokens report
Context cache                          unit: ctx (random and directed)        hit, miss, merge, evict, write-back
Key and page checks, 4 KB split        top: unaligned, paged regions          violation kinds, split
DMA ordering, ROB, realignment         unit: dma                              ROB full, error responses
TX frame build, checksums, CRC         unit: txb checksum; top: scapy/zlib    VLAN, payload sizes
RX parse, drops by reason              top: malformed frames from scapy       every drop reason
Responder PSN check                    top: link duplicate and reorder        expected, duplicate, out of sequence
Placement, receive WQEs, CQEs          top: write, write-imm, send, send-imm  CQE kinds, phase wrap
ACK coalescing, ACK processing         top: all writes                        coalesced ACK, NAK sequence
CQE ordering after payload writes      top: slow write responses              CQE held on retire pointer
CQ overflow, moderation, interrupts    top: overflow, moderation              count and timer firing
Errors and flush                       top: SLVERR on gather, key violation   error CQE, flush CQEs, async event
Counters and debug window              top: register access under traffic     snapshot, context read
Reset under traffic                    unit: async FIFO, ctx; top             either domain reset
=====================================  =====================================  ======================================

Corner cases of the requirements
--------------------------------

=======================================================  ==============================================
corner case                                              where it is reached
=======================================================  ==============================================
an ACK arriving in the cycle its timer fires             top: retransmission test forcing ACK timing
                                                         (needs the timer wheel; not built yet)
a context write-back racing a new miss on the same QP    unit: ctx write-back race test
a PSN wrap inside a selective-repeat window              top: selective repeat with a PSN near 2^24
                                                         (needs selective repeat; not built yet)
a duplicate Read arriving while its response is sent     top: Read with link duplicate (needs Read)
an SLVERR in mid-gather while other QPs' CQEs are bound  top: SLVERR on a gather range, several QPs
for the same CQ                                          sharing one CQ
=======================================================  ==============================================

Measurements
------------

Each figure is measured in cycles by a testbench monitor and printed in a parseable line; the
README names the make target that ran it.

* Doorbell to first TX beat, descriptor (pushed WQE) and context hits, single-packet Write:
  target at most 40 core_clk cycles plus the memory model's read latency.
* Last RX beat to the ACK's first TX beat: target at most 60 core_clk cycles.
* 64-byte Writes over 256 QPs, MAC always ready: target at least one frame per 5 core_clk
  cycles.
* 4 KB Writes over 64 QPs, MAC paced at 100 Gb/s: TX idle under 3% of the cycles with tready
  high and work pending.
* 1,024 QPs over 512 context entries, 200-cycle memory latency: 4 KB Write throughput within
  10% of the all-hit run.
* Selective repeat at one drop per 1,000 packets: goodput at least 90% of the loss-free run.
