# Omaha-RNIC

An RDMA NIC datapath IP block for Ethernet-attached SSD controllers: reliable connections on one
Ethernet port, RDMA Write, Read and Send over a proprietary transport in UDP/IPv4, between a
512-bit AXI4 memory port and a MAC client interface. Verilog-2005 RTL, a SystemVerilog
verification environment on Verilator, and the specification in `doc/`.

This is a development snapshot: the units of the Write and Send paths are in RTL and connected in
the final top level, and a Write crosses two linked instances, but the end-to-end tests do not
pass yet and several features are not built. The known-issues list below says what is missing
or failing.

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
- Scheduler: 64-deep doorbell FIFO, active-queue bitmap, per-queue tables in RAM, deficit
  round-robin over four classes, burst re-queue, parking on window full, freeze and single step.
- Descriptor cache: SQ and RQ cell arrays with owner tags and generations, threshold refill split
  at ring wrap and 4 KB, stale-refill drop, WQE push install, replay restart, debug reads.
- Segmenter: eight services in flight, SGE walk (up to 16), per-packet commands at the QP's MTU,
  Write, Write with immediate, Send, Send with immediate, raw frames, Read request packets, PSN
  wrap, token bucket, window check, context write-back, window records, rewinds, error flush.
- Context cache: one lookup per cycle for reads and masked writes (two-port data array with
  forwarding), per-line logical queues in the dynamic multi-queue, per-set queues of parked
  requests, ROB, miss merging, one fill per set, write-back buffer with the write-back/miss race
  handled, fill and write-back errors, debug reads.
- Key and translation unit: key and page caches, walks through the DMA context client, PD,
  bounds and rights checks, 4 KB split, violations marked in their stream.
- DMA engine: five weighted clients, bursts of at most 1 KB never crossing 4 KB, read ROB
  reserved at issue, realignment both ways, scatter from the RX buffer, retirement pointer.
- TX frame builder: shared packet buffer with credits, Ethernet/802.1Q/IPv4/UDP headers,
  checksums and CRC-32 computed as payload is written, ACK > read response > request
  arbitration of whole frames, TX asynchronous FIFO.
- RX parser: RX asynchronous FIFO, store-and-forward buffer in 256-byte blocks, parse and checks
  of every header, CRC and checksums, dispatch by class, drops counted by reason with a log.
- Responder: PSN check (expected, duplicate, out of sequence with one NAK per gap), Write
  placement, Send and Write with immediate into receive WQEs, receive CQEs, NAK access, RNR NAK,
  ACK coalescing.
- Requester ACK processing: window records per QP, cumulative ACK retirement with CQEs,
  Go-Back-N rewind on NAK sequence.
- Completion unit: CQ table, CQEs held until their payload writes retired, overflow, moderation by
  count and timer on eight vectors, async event ring, the QP error controller.
- Observability: 64 counters of 48 bits with snapshot-and-clear, context-line debug window.

## Not built yet

RDMA Read (responses and the read-request table; a Read request is answered NAK invalid),
selective repeat, RNR retry with delay, Toeplitz
hashing and the indirection table (raw frames go to raw queue 0), the trace buffer, debug-window
reads of descriptor cells, timers and keys (the units' own registers serve them), and the CI
stages that come once every unit runs at the top level (coverage, formal, mutants), `make synth`
and `make pnr`.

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

## Measured results

Each figure names the make target that measured it; targets are the requirements'.

| figure | target | measured | make target |
|---|---|---|---|
| context cache lookups per cycle, all hits, reads only | 1 per cycle | 1.00 (both configurations) | `make test TESTS='ctx_all_hit_rd_*'` |
| context cache lookups per cycle, all hits, 40% masked writes | 1 per cycle | 1.00 (both configurations) | `make test TESTS='ctx_all_hit_*'` |
| context cache miss latency, 200-cycle memory | — | 214 cycles enclosure, 220 boot | `make test TESTS='ctx_miss_lat_*'` |

The top-level figures (doorbell to first TX beat, last RX beat to ACK, 64-byte Write frame rate,
4 KB TX idle fraction, 1,024 QPs over 512 entries, selective-repeat goodput) are not measured
yet: the end-to-end tests that measure them do not pass.

## Known issues

Failing tests stay in the suite; each is listed in `dv/known_failing.txt` with its reason, and
reported there as KNOWN-FAIL (not counted as a failure) until it passes.

Failing tests
- End-to-end tests on two linked instances: single- and multi-packet RDMA Writes, paced, with
  link reordering, duplication and mid-message drops (Go-Back-N recovery), and malformed RX
  frames passed in their last runs before landing; they stay listed in `dv/known_failing.txt`
  until a full run of the final code confirms them. Failing: the error CQE of a local-protection
  failure names the previous WQE (`e2e_write_viol_*`); the scoreboard tests (`rc_*`) are
  undiagnosed. `e2e_write_drop_*` (drops recovered by the retransmit timer) pass.

Targets not yet measured or at risk
- Doorbell to first TX beat (target 40 cycles plus one memory read) and last RX beat to the ACK
  (target 60 cycles) are printed by the end-to-end Write tests, which do not pass yet, so no
  figure is claimed; the first runs printed values above both targets at boot-25g.
- The other top-level targets are not measured.

Weaknesses found by reasoning or probes
- Asynchronous FIFO: when both resets overlap while the writer is inside a frame, the rest of
  that frame is delivered as a new frame (an overlapping reset is treated as the power-up reset,
  which must let the next frame through); a seed sweep of the unit bench showed it in about 9% of
  its resume-mode runs. After a `core_rst` that cuts a TX frame, the next TX frame is dropped.
  The unit bench does not yet compile the FIFO's bound checker.
- The RX parser holds every class's dispatch while one class's consumer is full (its 16
  descriptor slots absorb it); ACK processing can wait behind responder back-pressure.
- The dynamic multi-queue and the free list use the two-port RAM wrapper at sizes above the
  architecture's 4 Kbit guideline.
- The context cache's ROB holds requests, not response data (responses are built from the line
  at the end of the pipeline); the TX buffer is two rings in one RAM rather than a
  dynamic multi-queue. Both are argued in the units' chapters.
- The key unit parks a client on its own miss (no hit under miss within one client).
- The completion unit keeps one global CQE order across CQs.
- A scatter write error is reported after the message's CQE may have been requested.
- A signaled raw frame's CQE is requested with its header, before its payload is gathered.
- DRR shares are exact only when the quantum is large against a burst.
- Nothing has been synthesized or timed yet; the 400 MHz pipelining is argued, not measured.
