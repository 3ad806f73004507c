# Omaha-RNIC

An RDMA NIC datapath IP block for Ethernet-attached SSD controllers: reliable connections on one
Ethernet port, RDMA Write, Read and Send over a proprietary transport in UDP/IPv4, between a
512-bit AXI4 memory port and a MAC client interface. Verilog-2005 RTL, a SystemVerilog
verification environment on Verilator, and the specification in `doc/`.

This is a development snapshot: every unit is in RTL and connected in the final top level.
RDMA Write, Write with immediate, Send and Send with immediate run between two linked instances
under the reference model and the end-to-end scoreboard; RDMA Read runs end to end (up to 16 local
SGEs); selective repeat runs on both sides for Writes, and at the responder for Sends of the
expected message; raw Ethernet queues with Toeplitz steering and checksum offload
run. Several features are not built or partial and several targets are missed; the lists below
say which.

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
  drop, WQE push install, replay restart, debug reads, hint requests (the block at a cell's
  next-WQE index, asked for at dispatch beside the context read), cell invalidation by
  `QP_CMD` INVAL (a queue created again).
- Segmenter: eight services in flight, SGE walk (up to 16), per-packet commands at the QP's MTU,
  Write, Write with immediate, Send, Send with immediate, raw frames (a signaled frame's CQE
  follows the TX frame builder's last payload read; checksum requests passed to the TX frame
  builder), Read requests (a resumed Read asks for the rest of its bytes), the WQE fence (a
  fenced WQE waits for every earlier WQE of its queue), the outstanding-Read limit
  (RD_REQ_DEPTH unanswered Reads per queue), PSN wrap, token bucket, window check,
  ack request on a message's last packet and on the packet that fills the window, context
  write-back, window records, Go-Back-N rewinds, one-packet replays for selective-repeat
  queues (a replay slot with its own PSN and offset, the queue's send position untouched),
  error flush.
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
  checksums and CRC-32 computed as payload is written, IPv4, UDP and TCP checksum offload for
  raw frames (request class), ACK > read response > request arbitration of whole frames, a
  cut-through TX asynchronous FIFO (a frame's beats leave on consecutive cycles) with its
  storage in a two-clock RAM.
- RX parser: RX asynchronous FIFO, store-and-forward buffer in 256-byte blocks, parse and checks
  of every header, CRC and checksums, a dispatch queue per class (requests, ACKs and read
  responses, raw frames) with its own descriptor and block credits, so that ACKs never wait
  behind requests, drops counted by reason with a log; raw frames steered by a Toeplitz hash
  over the IPv4 4-tuple or 2-tuple (40-byte key) through a 128-entry indirection table, non-IPv4
  to a default queue, IPv4/UDP/TCP checks and the hash in the receive CQE.
- Responder: PSN check (expected, duplicate, out of sequence with one NAK per gap), Write
  placement, Send and Write with immediate into receive WQEs, receive CQEs, NAK access, RNR NAK
  with the queue's RNR timer code, opcode-sequence checks (NAK invalid), ACK coalescing by count
  (`ACK_EVERY`) and by timer (`ACK_TIMER`), ack request forcing an ACK, no lost scatter-error
  report; selective repeat (out-of-order placement of Writes and of Send segments of the
  expected message, deferred completions of message ends placed out of order, SR bitmap shifted
  over Reads, EPSN advance over the received run, opcode-sequence checks on in-order packets); RDMA Read: the read-request table (per-queue lists in RAM, one operation per cycle,
  a duplicate walking only its queue's list; 256 entries, 16 at
  boot-25g; per-queue depth in the context), the read-response generator (round robin over
  queues, one packet per cycle within a Read, TX credits), duplicate Read replay from its PSN,
  NAK invalid for a full table or depth (on the ACK class, so it never waits on TX), NAK access
  for a refused rkey, PD, bounds or rights (decided when the Read is accepted, in order with the
  queue's other packets, so nothing behind a refused Read is placed).
- Requester retransmission: window records per QP, cumulative ACK retirement with CQEs,
  Go-Back-N rewind on NAK sequence, completion index kept at the oldest unfinished WQE, a
  retransmit timer wheel (1,024 slots at enclosure-100g, 64 at boot-25g; linked lists in RAM,
  one slot per timer tick) with the per-QP timeout and retry limit (7: no limit), a Go-Back-N
  rewind to the oldest unacknowledged PSN on expiry, and the retry-exceeded error past the
  limit; RNR retry after the NAK's delay through a second wheel entry per queue, with the RNR
  retry limit; selective repeat (SR_MODE): a NAK sequence resends the NAKed packet only and a
  timeout the oldest unacknowledged one; NAK-kind and rewind-kind events; read responses:
  implied ACK, placement through the key unit and the requester scatter client into all SGEs of
  the Read WQE (an SGE walk with a kept position per Read, the WQE's further blocks fetched
  through the descriptor cache's refill engine), implied NAK on a gap, Read CQEs after their
  write completions.
- Completion unit: CQ table, CQEs held until their payload writes retired, a scatter write
  error marking its message's CQE, overflow (the CQ's QPs move to ERROR on their next CQE),
  moderation by count and timer on eight vectors, async event ring, the QP error controller
  with SQ and RQ flush, error counters per source.
- Observability: 64 counters of 48 bits with snapshot-and-clear; the trace buffer (4,096 x 128
  bits, 256 at boot-25g) of TX and RX headers, scheduler dispatches and context misses, with
  source, QPN and opcode filters, an event or register trigger with pre- and post-trigger depth
  and readout under traffic; the debug window, which reads context lines and ways, descriptor
  cells, key and page cache slots and timer-wheel slots and entries under traffic through each
  unit's debug port (the units' own debug registers remain).

## Not built yet

Out-of-order placement of Sends of a later message than the expected one at the responder
(dropped, resent by the requester); the rate limiter's wake-up by the timer wheel (a
queue out of tokens busy-retries); the responder's receive-WQE prefetch and one-SGE-per-cycle
walk (a Send stalls the packets behind it); the segmenter's first packet command taken
straight from the context and WQE words (its line of the doorbell-to-first-beat budget); the CI
stages that come once every unit runs at the top level (coverage, formal, mutants); and
`make pnr`.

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
test` 391 s of it), before the Read, retransmission, error, raw-queue and trace tests were
added; with them, and with a two-job synthesis running beside it, it took about 17 minutes
(`make test` 921 s). With the selective-repeat, 16-SGE Read, debug-window and error-counter
tests and the larger RTL, `make test` took 2,086 s on this machine with little else running
(the run ended '388 passed, 1 failed', the failure fixed since), far over the ten-minute aim;
the longest tests are `rc_ctx_1024_enc` (438 s), `rc_err_ctx_wb_enc`, `rc_sr_goodput_enc`
and `rc_read_table_full_enc` (the last two stopped by the runner's 600 s limit).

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
| 1,024 QPs over 512 context entries, 200-cycle memory, 4 KB Writes, MAC paced: throughput against the all-hit case | within 10% | 30.520 against 30.519 payload bytes per cycle, ratio 1.000 (both at the paced port rate: the margin is not shown) | `make test TESTS='rc_ctx_1024_enc'` |
| key unit: other clients' hits during a 1,000-cycle walk | not delayed by the walk | mean 24.2, max 27 cycles (enclosure) | `make test TESTS='ktu_nonblock_*'` |
| doorbell to first TX beat, descriptor and context hits, 20-cycle memory | at most 40 + 20 cycles | 73 enclosure (missed), 77 boot | `make test TESTS='rc_lat_db_*'` |
| last RX beat to the ACK's first TX beat | at most 60 cycles | 54 enclosure (met), 55 boot | `make test TESTS='rc_lat_ack_*'` |
| 64-byte Writes over 256 QPs, MAC always ready | at most 5 core_clk cycles per frame | 5.544 (missed) | `make test TESTS='rc_perf_rate_enc'` |
| 4 KB Writes on 64 QPs, MAC paced: TX idle with work pending | under 3% | 0.000% (the idle monitor itself has not been reviewed) | `make test TESTS='rc_perf_idle_enc'` |
| a key walk at 2,000-cycle memory while 64 QPs send 4 KB Writes with key hits, MACs paced: those QPs' TX idle with work pending over the walk | under 3% | 70.376% (missed) | `make test TESTS='rc_cold_key_idle_enc'` |
| selective repeat, 1 drop in 1,000 data frames (one drop, in a window of about 1,000 frames), 4 KB Writes, MACs paced: goodput against the loss-free run | at least 0.90 | 1.0000 (30.476 against 30.477 payload bytes per core_clk cycle; one frame sent again) | `make test TESTS='rc_sr_goodput_enc'` (run by its command line directly, without the runner's 600 s limit: 454 s) |
| boot-25g synthesis: standard cells, flops, macros (revision e7f20fd) | — | 1,009,582 cells, 180,061 flops, 204 macros | `make synth-boot` |
| boot-25g worst setup slack, slow corner, ideal clocks, no wires (revision e7f20fd) | no negative slack | core_clk +413.8 ps, mac_clk +1,914.8 ps, crossings +2,081.4 ps (ab7d013, before the register stage into the timer wheel: core_clk -76.7 ps) | `make synth-boot` (its timing step) |

Not measured: the responder's 64-byte Send rate (`rc_perf_send_enc` stalls before a figure,
below), enclosure-100g timing (below). The boot-25g figures are of revision e7f20fd, the first landing's
merged RTL with the register stage between requester retransmission's record walk and the
timer wheel; nothing merged after it is synthesized (a `make synth-boot` of the revision
before this tree's selective-repeat, Read-placement, debug-window and egress changes was killed
by the machine's memory limit while other builds ran, so those changes have no synthesis or
timing figure; the *Synthesis* chapter gives the runs of a230bab, d028202, ab7d013 and
e7f20fd).

## Known issues

Failing tests stay in the suite; each is listed in `dv/known_failing.txt` with its diagnosed
reason and reported there as KNOWN-FAIL (not counted as a failure) until it passes.

Failing tests
- `rc_sr_send_enc`: a gap closes with nothing marked beyond it while the packets A sent after
  it were not marked at B (a Send whose MSN is not RMSN is dropped on arrival), so no NAK names
  them and A's selective-repeat timeout resends one packet per retransmit timeout; the traffic
  test's CQE watchdog fires with 6 CQEs outstanding. Not fixed.
- `rc_sr_goodput_enc`: decided now (one drop in the block of 1,000 frames, the periodic drop
  of the link model; ratio 1.0000, target met), but not within the three-minute aim: the run
  took 454 s (434 s of CPU) on this machine with other builds running, 487 us of simulated time
  at about 1.1 us per second, most of it the 1,000-frame block at 100 Gb/s (about 335 us); on
  a loaded CI machine it may still exceed the runner's 600 s per-test limit, so it stays
  listed.
- `rc_read_nak_order_*` (both configurations, a Read refused at acceptance or a refused Write
  behind a Read whose responses are still being generated): the tail's NAK access leaves on
  the ACK class and reaches A before every read response of the queue's earlier Read, so A
  completes that Read with a remote access error where the Responder chapter's ordering rule
  (Read requests, Table: per-queue order of the responder's answers) has it complete with its
  data. Found by reasoning, now driven by these tests; the RTL is not fixed.
- `rc_sr_send_all_*`: selective repeat for Sends of any message in the window (placement at
  RQ_CI + (MSN - RMSN) x stride) is not built on this tree: A sends again a Send that B had
  received (dropped unmarked behind a gap), which the test reports and stops at.
- `rc_perf_send_enc`, `rc_perf_send_rq_enc`: 64-byte Sends over 256 QPs overflow B's request
  dispatch (487 frames dropped as CLASS_FULL: the responder takes Sends more slowly than A sends
  them), then the traffic stalls with 1,952 CQEs outstanding: a Send delivered to B and not
  placed is never resent by A in 50,000 cycles, and one requester stops at SQ_CI 6 of 8 with
  nothing unacknowledged (not traced; the arm-event queue overflow listed below is suspected).
  No rate is measured; the second line also runs out of the runner's 600 s.
- `rc_read_gbn_boot`: a Read of A QP 7 completes with a remote invalid-request error where
  the model expects success. Traced in the dumped frames: A stays within its outstanding-Read
  limit of 2 (now built), but reordered read responses made A rewind twice into an earlier
  Read, B replayed it twice, and A's next new Read reached B while B still generated the
  second replay; B, at its depth with the oldest entry still being answered, refused it with
  NAK invalid (the responder's rule). Not fixed: it needs the responder to recycle an entry
  whose replay the requester no longer needs, or the requester to account for the Read
  requests it sent again.
- `rc_read_table_full_enc`: the run needs far more simulated time than the 600 s wall-clock
  limit of `dv/run_tests.py` allows (a direct run had not ended after 25 minutes), and its
  cycle limits (+stall_cycles=400000, +max_cycles=3000000) lie far beyond what the
  enclosure-100g bench simulates in 600 s (roughly 300 to 500 core cycles per CPU second), so
  no cycle watchdog fires. By reasoning: each of B's data reads is held +hold = 81,200 cycles
  from its own issue and at most 64 reads are outstanding, so the 256 Reads' data come in at
  least four rounds of the hold, and A's retransmissions during the hold add replays whose
  reads are held again. The test's premise of one hold for all Reads contradicts the 64
  outstanding reads; whether the run would end and pass is not determined.
- `rc_raw_burst_boot`: the raw dispatch queue now holds as many frames as the raw class's
  blocks (32 descriptors at boot-25g, 256 at enclosure-100g, where `rc_raw_burst_enc` now
  passes), but at boot-25g the 8 KB RX buffer's 30 raw blocks still overflow: 24 of 201 frames
  dropped as CLASS_FULL, because the responder takes raw frames far more slowly than short
  frames arrive (about one per 60 core cycles in this test, with a descriptor-cache refill of
  a raw queue's receive WQEs about every second frame; not traced to signals). The
  requirements give no raw frame rate; the responder's raw rate is not measured by a monitor.
- `rc_err_ctx_wb_enc`: the context cache now holds a queue whose write-back failed as broken
  (every fill of it fails until firmware's INVAL), which removes the fault this test showed (a
  fill of the older context armed a queue still linked in the timer wheel); after the broken QP
  is re-created, A now sends one message's packets with another WQE's fields (opcode, length,
  remote address, rkey): not traced. `rc_err_ctx_wb_boot` passes.
- `rc_dbg_desc_wimm_boot`: with Writes with immediate in the mix, B QP 39 goes to ERROR
  (local length error, as the traffic makes it) and none of its receive CQEs is written, the
  error CQE nor the flush CQEs (the same with the debug reads off): B's RQ flush of that queue
  (responder or the error controller's flush request), not traced to a signal.
- `rc_perf_rate_enc`: 5.544 core_clk cycles per 64-byte frame against at most 5. Requester
  retransmission retires ACKs one at a time (about seven cycles each) while they arrive about
  every five, so A's RX parser drops ACK frames (CLASS_FULL); the timer recovers them.
- `rc_lat_db_enc`: doorbell to first TX beat 73 cycles against 60 (77 at boot-25g, printed
  without a verdict). Measured (budget) per unit: csr 2 (2), scheduler 4 (4), context and
  descriptor 5 (5, the descriptor hint read beside the context read), segmenter 7 (3: the
  first packet command goes through the load pipeline, the engine's swap and the piece queue;
  taking its fields straight from the context and WQE words is not built), key unit 8 (5), DMA
  to AR 4 (3), ROB to TX buffer 8 (4), TX frame builder egress and TX FIFO 14 (10).
- `rc_cold_key_*`, `ktu_nonblock_same_*`: the key unit releases results in request order per
  client, because the TX frame builder pairs payload with headers by stream position, so a cold
  key's walk delays the later gathers of every QP on that client (about 2,200 cycles at the top
  level). Per-QP release needs a sequence tag through the DMA gather and the TX frame builder.
  With 4 KB Writes on 64 hot QPs, MACs paced, the hot QPs' TX idles 70.4% of the cycles with
  work pending during one 2,000-cycle walk (`rc_cold_key_idle_enc`; the architecture's figure
  is under 3%), 81.0% with four walks of 200 to 3,000 cycles (`rc_cold_key_frames_enc`); the
  payload-against-header frame checker of those tests finds no mismatch (321 and 132 frames).
- `async_fifo_*_sweep_wr_rd`, `async_fifo_*_sweep_rd_wr`: when both resets overlap while the
  writer is inside a frame and the writer resumes that frame, the rest of it is delivered as a
  new frame: a joint reset cannot be told from the power-up reset. At the top level this is the
  RX side (the MAC keeps sending through `mac_rst`), where the RX parser's length and CRC checks
  drop the fragment. The TX side (the frame builder is reset with `core_rst`) leaves both sides
  empty and the next frame whole after either reset or both (`async_fifo_*_frst`).

Targets missed or not measured
- Doorbell to first TX beat is missed after three attempts (the scheduler's idle-class bypass,
  the cut-through TX FIFO, egress before the frame's CRC and checksums, the descriptor hint
  beside the context read): 73 cycles against 60.
  The 64-byte frame rate is missed; its cause (ACK retirement at about seven cycles each) is
  diagnosed and not yet fixed. The last RX beat to the ACK meets 60 cycles at enclosure-100g
  (54).
- enclosure-100g was synthesized once (1,889,553 cells, 1,445 macros, 327,973 flops, of them
  74,121 in the TX FIFO's flops of that revision) but not timed: OpenSTA on that netlist ran out
  of the machine's 24 GB twice; `make synth` on a later revision was stopped in mapping for the
  same reason. No enclosure-100g slack is claimed.
- boot-25g is far past the 40,000-cell rule (1,009,582 cells at e7f20fd; eleven of its thirteen
  units are each over 40,000), so `make pnr` must run unit by unit after the units shrink (the
  *Synthesis* chapter lists the largest arrays per unit). No layout has been run.
- Selective-repeat goodput is measured (ratio 1.0000 against at least 0.90) by a run of 454 s,
  over the three-minute aim for that test; the architecture's 64-byte Send rate at the
  responder is not measured (`rc_perf_send_enc` stalls).
- `make ci` takes about 35 minutes on this machine (above), over the ten-minute aim; the
  longest tests are `rc_ctx_1024_enc` (438 s), `rc_err_ctx_wb_enc` (449 s) and two that the
  runner stops at 600 s.

Weaknesses found by reasoning or probes
- Selective repeat at the responder: a Send segment out of order is placed only for the
  expected message (MSN = RMSN: the WQE of a later message cannot be found without reading the
  ones before it); the opcode sequence is not checked over a run of marked packets nor on the
  first in-order packet after one.
- Read: the requester's fence waits for every earlier WQE, not only Reads, and counts a Read
  complete when its record retires (before its write completions); the outstanding-Read
  limit's wake-up can race the retirement's context write (a hang not excluded by design,
  *WQE parser and segmenter*, Not built and limits);
  an ACK covering Writes past an unfinished Read retires nothing past the Read; the requester's
  failed-queue list holds four queues; a refusal that finds the responder's 4-entry refusal
  queue full is dropped (counted); read-response jobs queued for a queue still run after it
  enters the error state; after a key refusal the Read's remaining packets are still issued and
  each is NAKed; read-request table entries stay with their queue (firmware keeps the sum of
  depths within the table); the table's per-queue lists need a queue table of `NUM_QP` rows
  (33 bits each, 540 Kbit at enclosure-100g) and its D stage (row forwarding, then a 256-way
  select of the head's job count) is not synthesized or timed; a duplicate Read holds the table
  for its walk (up to 17 cycles), and the Read of a queue whose last 16 Reads wrapped the PSN
  space is not compared with the older entry holding its PSN (a duplicate takes the newest); the Read requester's window record is 468 bits (256 Kbit more at enclosure-100g);
  the read-request table's refusal NAKs leave after the queue's earlier read responses, but the
  NAKs the responder's tail sends on the ACK class (a Read refused at acceptance, a Write, Send
  or Read refused while an earlier Read of its queue is still being answered) overtake those
  responses, so the requester completes the earlier Read in error without its data (shown for
  a Read refused at acceptance and a refused Write by `rc_read_nak_order_*`, failing); a
  refusal of a queue that already has a deferred refusal sends
  its error report but no NAK.
- RNR: during an RNR wait the segmenter keeps sending the packets after the NAKed one, up to
  the window, and they are resent; a fill error on the RNR wait expiry's context read leaves
  RNR_WAIT set; `rc_ack_at_expiry_*` depends on a calibration of tick spacing and ACK latency.
- Errors: a QP whose overflow report finds the 8-entry queue full keeps running until a later
  CQE for that CQ; a CQE write-error mark on an overflowed CQ clears its overflow bit; with a
  persistent descriptor error the flush does not get past the failing block.
- Raw queues: writing KEY or HASH_CTRL during raw traffic can give a frame mixed values (the
  chapter says to change them with steering off); IPv4 options and stacked 802.1Q tags are not
  steered or offloaded.
- Debug window: a wheel entry read in the cycle of an arm may return the pointer from before
  the arm (a walk of the wheel through the window is not atomic, as the chapter says).
- Selective repeat: the requester resends one packet per NAK or timeout, so a tail of packets
  that B did not mark (a later message's Send, dropped on arrival) is recovered one packet per
  retransmit timeout (`rc_sr_send_enc`); a NAK past an unfinished Read and the end of an RNR
  wait still rewind Go-Back-N on a selective-repeat queue; deferred completions are 8 records
  for the unit, one per queue (a second message end out of order is dropped and resent).
- Context cache: the broken-queue set that keeps a QP broken by a write-back error from running
  on the older context holds 8 queues; a ninth broken queue before firmware re-creates one is
  not recorded (`QP_STATUS[1]`) and runs on the older context. The unit testbench runs the
  cache without the set (its scoreboard expects later fills of such a queue to succeed); only
  `rc_err_ctx_wb_*` run it.
- Responder placement engine: it walks one Send at a time (one SGE per three cycles, one RQ
  block read outstanding), so a Send stalls the packets of every queue behind it;
  `omr_resp.v`, `omr_retx.v` and `omr_seg_ctl.v` are still past the coding standard's size
  (mostly ports and wiring in the first two).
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
- Retransmit timer: an arm event dropped when its 16-entry queue is full (sticky STATUS[2])
  leaves that queue unprotected until its next ACK; firmware must not clear TMR_QUEUED or
  RNR_WAIT while the queue is linked. The wheel has two entries per queue (retransmit and RNR
  wait): its next-pointer RAM is 32,768 x 16 bits at enclosure-100g.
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
  reported as the QP broken (async event); the context cache fails every fill of the queue
  until firmware's INVAL, and firmware re-creates the QP (*Integration guide*, Re-creating a
  broken QP).
- The SQ flush after a fatal NAK starts at CPL_IDX, which requester retransmission writes
  through its own context write queue as it sends the error report; that the flush's context
  read comes after this write is not enforced.
- A scatter write error's mark goes to the queue's next responder CQE; a Write without
  immediate has no CQE of its own, so the mark goes to the next one, and if that is a flush CQE
  it keeps the flush status: only the async event then names the cause. After a responder
  scatter error the context's ERR_SYN reads the flush status. A deadlock of four held failing
  scatters against an error controller waiting on the responder is not excluded by design.
- DRR shares are exact only when the quantum is large against a burst.
