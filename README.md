# Omaha-RNIC

An RDMA NIC datapath IP block for Ethernet-attached SSD controllers: reliable connections on one
Ethernet port, RDMA Write, Read and Send over a proprietary transport in UDP/IPv4, between a
512-bit AXI4 memory port and a MAC client interface. Verilog-2005 RTL, a SystemVerilog
verification environment on Verilator, and the specification in `doc/`.

This is a development snapshot: the units of the Write and Send paths are in RTL and connected in
the final top level, and RDMA Write, Write with immediate, Send and Send with immediate run
between two linked instances under the reference model and the end-to-end scoreboard. Several
features are not built and several targets are missed; the lists below say which.

## Block diagram

```
             AXI4-Lite (regs, doorbells, push windows)                 irq[7:0]
                   |                                                       ^
                   v                                                       |
   +-------+  doorbells  +-------+  dispatch  +-----+  pkt cmds  +-----+   |
   |  csr  |------------>| sched |----------->| seg |----------->| ktu |   |
   +-------+             +-------+  <- report +-----+  headers   +-----+   |
     | QP cmds               ^ kick     |  ^ WQE blocks  |          | fragments
     v                       |          v  |              v          v
   +-----+  context lines  +------+  +------+          +-----+   +-----+  gather  +-----+
   | ctx |<--------------->| retx |  | desc |          | txb |<--| dma |--------->| txb |
   +-----+  (all units)    +------+  +------+          +-----+   +-----+          +-----+
      ^                       ^          ^    ACK desc    ^  |  AXI4 manager (512 b)  |
      |                       | ACK/NAK  |                |  v                        v
   +------+  requests  +------+          |  RQ blocks  +------+   scatter from RX  TX FIFO
   | resp |<-----------| rxp  |<-- RX FIFO <-- MAC     | resp |   buffer           --> MAC
   +------+            +------+                        +------+
      |  CQE requests                                   (mac_clk: FIFO MAC sides only)
      v
   +----+  CQEs, events, error flush     +-----+  counters, debug window
   | cq |------------------------------->| obs |
   +----+                                +-----+
```

Units (one folder each under `rtl/`): register block `csr`, doorbell scheduler `sched`,
descriptor cache `desc`, WQE parser and segmenter `seg`, context cache `ctx`, key and
translation unit `ktu`, DMA engine `dma`, TX frame builder `txb`, RX parser `rxp`, responder
`resp`, requester retransmission `retx`, completion unit `cq`, observability `obs`, and the
common cells `common`. The specification: `doc/architecture.rst`, `doc/interfaces.rst`,
`doc/transport.rst`, `doc/dram.rst`, `doc/registers.rst`, `doc/integration.rst`,
`doc/testplan.rst`, and one chapter per unit in `doc/units/`.

## Configurations

| parameter | enclosure-100g (`omr_enclosure_100g`) | boot-25g (`omr_boot_25g`) |
|---|---|---|
| data path | 512 bits | 128 bits |
| QPs / raw queues / CQs | 16,384 / 64 / 1,024 | 64 / 4 / 16 |
| context cache | 512 entries, 4-way, ROB 256 | 16 entries, 2-way, ROB 16 |
| descriptor cells (SQ / RQ) | 256 x 8 / 256 x 4 | 8 x 4 / 8 x 4 |
| key / page cache, walks | 128 / 256, 4 | 16 / 32, 2 |
| AXI reads / writes outstanding | 64 / 32 | 8 / 8 |
| DMA read ROB, TX buffer, RX buffer | 16 KB, 32 KB, 64 KB | 2 KB, 4 KB, 8 KB |
| largest MTU | 4096 | 1024 |

## Features in RTL

- AXI4-Lite register block: global registers, QP commands through the context cache, SQ/RQ/CQ
  doorbells, WQE push windows, register buses to every unit block, interrupt status, mask, clear.
  Global enable (`CTRL[0]`): doorbells are recorded while it is clear and served once it is set;
  RX frames arriving while it is clear are dropped and counted (reason DISABLED).
- Scheduler: 64-deep doorbell FIFO, active-queue bitmap, per-queue tables in RAM, deficit
  round-robin over four classes with an idle-class bypass, burst re-queue, parking on window
  full, freeze and single step.
- Descriptor cache: SQ and RQ cell arrays with owner tags and generations, one operation per
  cycle on a two-port record array, threshold refill split at ring wrap and 4 KB, stale-refill
  drop, WQE push install, replay restart, debug reads.
- Segmenter: eight services in flight, SGE walk (up to 16), per-packet commands at the QP's MTU,
  Write, Write with immediate, Send, Send with immediate, raw frames (a signaled frame's CQE
  follows the TX frame builder's last payload read), Read request packets, PSN wrap, token
  bucket, window check, ack request on a message's last packet and on the packet that fills the
  window, context write-back, window records, Go-Back-N rewinds, error flush.
- Context cache: one lookup per cycle for reads and masked writes (two-port data array with
  forwarding), per-line logical queues in the dynamic multi-queue, per-set queues of parked
  requests, internal re-tries bounded against client requests, ROB, miss merging, one fill per
  set, write-back buffer with the write-back/miss race handled, fill and write-back errors,
  debug reads.
- Key and translation unit: key and page caches, a lookup pipeline that never stalls, a miss
  queue with up to four walks in flight (two at boot-25g) through the DMA context client, result
  reorder buffers per client, PD, bounds and rights checks, 4 KB split, violations marked in
  their stream.
- DMA engine: five weighted clients, bursts of at most 1 KB never crossing 4 KB, read ROB
  reserved at issue, realignment both ways, scatter from the RX buffer, retirement pointer held
  at a failing scatter write until the completion unit has its error.
- TX frame builder: shared packet buffer with credits, Ethernet/802.1Q/IPv4/UDP headers,
  checksums and CRC-32 computed as payload is written, ACK > read response > request
  arbitration of whole frames, TX asynchronous FIFO with its storage in a two-clock RAM.
- RX parser: RX asynchronous FIFO, store-and-forward buffer in 256-byte blocks, parse and checks
  of every header, CRC and checksums, a dispatch queue per class (requests, ACKs and read
  responses, raw frames) with its own descriptor and block credits, so that ACKs never wait
  behind requests, drops counted by reason with a log.
- Responder: PSN check (expected, duplicate, out of sequence with one NAK per gap), Write
  placement, Send and Write with immediate into receive WQEs, receive CQEs, NAK access, RNR NAK,
  ACK coalescing by count (`ACK_EVERY`) and by timer (`ACK_TIMER`), ack request forcing an ACK.
- Requester retransmission: window records per QP, cumulative ACK retirement with CQEs,
  Go-Back-N rewind on NAK sequence, completion index kept at the oldest unfinished WQE, a
  retransmit timer wheel (1,024 slots at enclosure-100g, 64 at boot-25g; linked lists in RAM,
  one slot per timer tick) with the per-QP timeout and retry limit (7: no limit), a Go-Back-N
  rewind to the oldest unacknowledged PSN on expiry, and the retry-exceeded error past the limit.
- Completion unit: CQ table, CQEs held until their payload writes retired, a scatter write
  error marking its message's CQE, overflow, moderation by count and timer on eight vectors,
  async event ring, the QP error controller with SQ and RQ flush.
- Observability: 64 counters of 48 bits with snapshot-and-clear, context-line debug window.

## Not built yet

RDMA Read (responses and the read-request table; a Read request is answered NAK invalid),
selective repeat, RNR retry with delay and the RNR retry limit, the rate limiter's wake-up by the
timer wheel, the responder's receive-WQE prefetch and one-SGE-per-cycle walk (a Send stalls the
packets behind it), Toeplitz hashing and the indirection table (raw
frames go to raw queue 0), the trace buffer, debug-window reads of descriptor cells, timers and
keys (the units' own registers serve them), moving the QPs of an overflowed CQ to ERROR on their
next CQE (the reference model predicts that they keep running), requester RX scatter error
handling (no Read responses yet), the CI stages that come once every unit runs at the top level
(coverage, formal, mutants), and `make pnr`.

## Build and test

The test command is

```
make ci
```

which runs `make lint` (Verilator -Wall and slang on both configurations, Verible format check,
the driver's compile), `make elab` (Yosys with read_slang on both configurations: no latch but
the clock gate's, no combinational loop, no undriven or multiply driven net) and `make test`
(every test of `dv/tests.txt` and `dv/**/tests.txt` through `dv/run_tests.py`). `.ci/run`
installs what these use and prints the summary line. `make test TESTS='ctx_*'` runs a subset.
Every top-level test runs on one bench top, `omr_tb_top` (one compile per configuration),
against the reference model and the end-to-end scoreboard. On an eight-core machine with nothing
else running, `.ci/run` on a clean clone took 7.5 minutes, package installs included (`make
test` 391 s of it).

Synthesis runs outside `make ci`: `make synth` (enclosure-100g), `make synth-boot` (boot-25g),
`make synth-unit UNIT=omr_csr SYN_CONFIG=boot`, then `make synth-timing SYN_CONFIG=...`
(OpenSTA at the slow corner; non-zero exit on negative setup slack). The *Synthesis* chapter
gives the settings and results. `FLOW_HOME` names the OpenROAD flow.

## Measured results

Each figure names the make target that measured it; targets are the requirements'.

| figure | target | measured | make target |
|---|---|---|---|
| context cache lookups per cycle, all hits, reads only | 1 per cycle | 1.00 (both configurations) | `make test TESTS='ctx_all_hit_rd_*'` |
| context cache lookups per cycle, all hits, 40% masked writes (random, same line, same set, same way) | 1 per cycle | 1.00 (both configurations) | `make test TESTS='ctx_*hit_*'` |
| context cache, hit clients beside 32 sets of parked misses | no loss | 0.547 lookups per cycle against 0.559 alone (enclosure) | `make test TESTS='ctx_conflict_hit_*'` |
| context cache miss latency, 200-cycle memory | — | 214 cycles enclosure, 220 boot | `make test TESTS='ctx_miss_lat_*'` |
| key unit: other clients' hits during a 1,000-cycle walk | not delayed by the walk | mean 24.2, max 27 cycles (enclosure) | `make test TESTS='ktu_nonblock_*'` |
| doorbell to first TX beat, descriptor and context hits, 20-cycle memory | at most 40 + 20 cycles | 91 enclosure (missed), 100 boot | `make test TESTS='rc_lat_db_*'` |
| last RX beat to the ACK's first TX beat | at most 60 cycles | 60 enclosure (met), 64 boot | `make test TESTS='rc_lat_ack_*'` |
| 64-byte Writes over 256 QPs, MAC always ready | at most 5 core_clk cycles per frame | 5.521 (missed) | `make test TESTS='rc_perf_rate_enc'` |
| 4 KB Writes on 64 QPs, MAC paced: TX idle with work pending | under 3% | 0.000% (the idle monitor itself has not been reviewed) | `make test TESTS='rc_perf_idle_enc'` |
| boot-25g synthesis: standard cells, macros | — | 1,009,279 cells, 86 macros | `make synth-boot` |
| boot-25g worst setup slack, slow corner, ideal clocks, no wires | no negative slack | core_clk +870 ps, mac_clk +1,866 ps, crossings +1,776 ps | `make synth-timing SYN_CONFIG=boot` |

Not measured: 1,024 QPs over 512 context entries at the top level, selective-repeat goodput
(not built), enclosure-100g timing (below).

## Known issues

Failing tests stay in the suite; each is listed in `dv/known_failing.txt` with its diagnosed
reason and reported there as KNOWN-FAIL (not counted as a failure) until it passes.

Failing tests
- `rc_ack_stall_boot`: B's 8 KB RX buffer fills while its scatter is held, frames from A are
  dropped as BUF_FULL and recovered by the retransmit timer, so two Writes complete up to about
  7,600 cycles after their last packet, beyond the test's bound.
- `rc_perf_rate_enc`: 5.521 core_clk cycles per 64-byte frame against at most 5. Requester
  retransmission retires ACKs one at a time (about seven cycles each) while they arrive about
  every five, so A's RX parser drops ACK frames (CLASS_FULL); the timer recovers them.
- `rc_lat_db_enc`: doorbell to first TX beat 91 cycles against 60. Measured (budget) per unit:
  csr 3 (2), scheduler 5 (4), context and descriptor 11 (5; the descriptor read waits for the
  context read), segmenter 9 (3), key unit 8 (5), DMA to AR 4 (3), ROB to TX buffer 8 (4), TX
  frame builder egress and TX FIFO 22 (10; the TX FIFO is store-and-forward).
- `rc_cold_key_*`, `ktu_nonblock_same_*`: the key unit releases results in request order per
  client, because the TX frame builder pairs payload with headers by stream position, so a cold
  key's walk delays the later gathers of every QP on that client (about 2,200 cycles at the top
  level). Per-QP release needs a sequence tag through the DMA gather and the TX frame builder.
- `async_fifo_*_sweep_wr_rd`, `async_fifo_*_sweep_rd_wr`: when both resets overlap while the
  writer is inside a frame and the writer resumes that frame, the rest of it is delivered as a
  new frame: a joint reset cannot be told from the power-up reset. At the top level this is the
  RX side (the MAC keeps sending through `mac_rst`), where the RX parser's length and CRC checks
  drop the fragment. The TX side (the frame builder is reset with `core_rst`) leaves both sides
  empty and the next frame whole after either reset or both (`async_fifo_*_frst`).

Targets missed or not measured
- Doorbell to first TX beat and the 64-byte frame rate are missed (above). The last RX beat to
  the ACK meets 60 cycles at enclosure-100g with no margin.
- enclosure-100g was synthesized once (1,889,553 cells, 1,445 macros, 327,973 flops, of them
  74,121 in the TX FIFO's flops of that revision) but not timed: OpenSTA on that netlist ran out
  of the machine's 24 GB twice; `make synth` on the current revision was stopped in mapping for
  the same reason. No enclosure-100g slack is claimed.
- boot-25g is far past the 40,000-cell rule (1,009,279 cells; nine of its thirteen units are
  each over 40,000), so `make pnr` must run unit by unit after the units shrink (the
  *Synthesis* chapter lists the largest flop arrays per unit). No layout has been run.
- 1,024 QPs over 512 context entries at the top level, and selective-repeat goodput, are not
  measured.

Weaknesses found by reasoning or probes
- Responder placement engine: it walks one Send at a time (one SGE per three cycles, one RQ
  block read outstanding), so a Send stalls the packets of every queue behind it;
  `omr_resp_eng.v`, `omr_resp.v` and `omr_seg_ctl.v` are still past the coding standard's size.
- Responder ACK latency: about 20 core cycles from the RX descriptor to the ACK descriptor on a
  context hit, above its 12-cycle share, because the ACK waits for the key unit's check of the
  packet's placement.
- RX buffer accounting: the per-class block credit counts a frame from its verdict, so blocks of
  frames still in reception are in no class's credit, and a stalled class leaves only two
  blocks to the others.
- A timer ACK does not reset the context's ACK_PEND count, so the next ACK by count may follow
  it after fewer than `ACK_EVERY` packets.
- The `rc_*` random tests run the MAC models unpaced, above the port rate, so RX drops happen
  by design of the test and are recovered by the retransmit timer.
- Retransmit timer: no test reaches the retry limit (the retry-exceeded error path is not
  exercised), none forces an ACK into the cycle its timer fires (the chapter states the
  behaviour and a bound checker holds that an expiry never retires a record); an arm event
  dropped when its 16-entry queue is full (sticky STATUS[2]) leaves that queue unprotected until
  its next ACK; firmware must not clear TMR_QUEUED while the queue is linked.
- Context cache: an internal re-try waits up to 15 cycles while clients are eligible, so chains
  of parked requests drain more slowly under load; a set with more distinct parked QPs than ways
  parks every request until its queue empties.
- Key unit: misses to the same key or page are not merged; the 4-bit invalidation generation
  could let a walk in flight across 16 invalidations install stale data; invalidating one key
  drops every cached page.
- The context cache's ROB holds requests, not response data (responses are built from the line
  at the end of the pipeline); the TX buffer is two rings in one RAM rather than a dynamic
  multi-queue. Both are argued in the units' chapters.
- The completion unit keeps one global CQE order across CQs. A context write-back error is
  reported as the QP broken (async event) and leaves the QP running on the older context in
  DRAM. A descriptor read error during the SQ flush walk ends the walk at that WQE.
- The SQ flush after a fatal NAK starts at CPL_IDX, which requester retransmission writes
  through its own context write queue as it sends the error report; that the flush's context
  read comes after this write is not enforced.
- A scatter write error's mark goes to the queue's next responder CQE; a Write without
  immediate has no CQE of its own, so the mark goes to the next one, and if that is a flush CQE
  it keeps the flush status: only the async event then names the cause. After a responder
  scatter error the context's ERR_SYN reads the flush status. A deadlock of four held failing
  scatters against an error controller waiting on the responder is not excluded by design.
- No test posts a raw frame, so the raw-frame CQE hold is not exercised.
- DRR shares are exact only when the quantum is large against a burst.
