DMA engine unit testbench
=========================

The unit testbench of the DMA engine ``omr_dma`` (top ``omr_dma_tb``, files in
``dv/unit/dma``, file list ``dv/unit/dma/dma_tb.f``, test lines in ``dv/unit/dma/tests.txt``).
Its stimulus, reference model and checks are written from the specification: the chapter *Unit
interfaces* (sections Conventions, Top-level ports for the AXI4 manager rules, DMA client
ports) and, from the chapter *DMA engine*, only what it states about the engine's ports, its
ID scheme, its AXI constants and its event bits. No expected value comes from the design.

.. contents::
   :local:

Running
-------

``make test TESTS='dma_*'`` builds and runs every test of ``dv/unit/dma/tests.txt`` (the runner
reads every ``dv/**/tests.txt``). A configuration is chosen at compile time with
``-DCFG_ENCLOSURE`` (DATA_W 512, AXI_RD_OUT 64, AXI_WR_OUT 32, ROB_BYTES 16384, RXBUF_BYTES
65536) or ``-DCFG_BOOT`` (DATA_W 128, AXI_RD_OUT 8, AXI_WR_OUT 8, ROB_BYTES 2048, RXBUF_BYTES
8192); AXI_ID_W is 6 in both. Compiling with neither stops at an undefined macro.

Plusargs: ``+test=NAME``; ``+seed=N`` (every random choice of the bench); ``+n_rd=N``,
``+n_pkt=N``, ``+n_wr=N``, ``+n_frames=N`` (traffic per read client, gather stream, write
client and scatter port); ``+max_cycles=N``; ``+verbose=N``; and the options below
(``+w_early``, ``+wd_early``, ``+addr_bit31``, ``+ev_b_strict``, ``+perf_pkts``,
``+n_zero_scatters``).

A test passes when it exits 0, prints ``TEST PASSED: <n> transactions, <m> checks`` and prints
no ``TEST FAILED``, ``%Error`` or assertion failure. ``TEST PASSED`` is printed only when no
check failed, at least one check ran and at least one transaction was checked; before it, a
summary line gives the transactions checked per client, the AXI and RX buffer counts and the
cover counters. Every failed check prints ``TEST FAILED: cycle <c>: <component>: <reason>``
(the first 40; all are counted) and the test ends with ``TEST FAILED: <n> check failures`` and
``$fatal``; after 400 failures it stops early. The cycle watchdog prints ``TEST FAILED:
watchdog`` with what is still pending and calls ``$fatal`` after ``+max_cycles`` cycles
(default 3,000,000) or after 20,000 cycles without any transfer while work is pending.

Structure
---------

Layered and class-based on small classes of its own (no UVM, no factory, phases or
configuration database), one class per file, collected by the package ``omr_dma_tb_pkg``.

``omr_dma_tb``
   Top: clock, the engine with the configuration's parameters connected by name to the
   interfaces, the bench's AXI checker, one hold checker per engine-driven channel with a
   ready, and the test chosen by ``+test``. It acknowledges held responder scatter errors
   (``scat_err_ack``) as the completion unit does, one per failing responder scatter
   completion: one every eighth cycle while some are unacknowledged.
``omr_dma_tb_cfg_pkg``
   Sizes of the configuration, port and event-bit names.
``omr_dma_*_if``
   Interfaces: ``rd`` (read client), ``wr`` (write client), ``gat`` (gather stream), ``sc``
   (scatter port), ``rxb`` (RX buffer port), ``axi`` (AXI4), ``misc`` (reset, configuration,
   events, gauges and the retirement pointer).
``omr_dma_tb_axi_chk``, ``omr_dma_tb_hold_chk``
   Concurrent assertions (see Checks).
``dma_rng``, ``dma_log``, ``dma_component``, ``dma_cover``
   Base classes: a xorshift generator per component seeded from ``+seed`` and the component's
   name (``randomize()`` is not used); checks, messages and the verdict; the component base
   with ``drive()``, ``sample()``, ``reset_state()``, ``end_check()``; named cover counters.
``dma_env``
   The components and the cycle loop: at each falling clock edge every component drives its
   outputs for the coming rising edge; four time units later every component samples the
   transfers of that edge, the memory model first. Reset, the idle check after reset and the
   watchdog live here.
``dma_rd_agent`` (three), ``dma_gat_agent`` (two), ``dma_wr_agent`` (two), ``dma_sc_agent`` (two)
   The clients (see Stimulus).
``dma_axi_mem``, ``dma_mem``, ``dma_err_plan``, ``dma_axi_burst``
   The AXI4 memory model, its sparse store and its error plan.
``dma_rxb_model``, ``dma_rxb_frame``, ``dma_rxb_read``
   The RX buffer model behind the engine's RX buffer read port.
``dma_ref_model``, ``dma_scoreboard``
   The reference model and the checks against it.
``dma_ev_mon``, ``dma_prio_mon``
   Event and gauge checks; the gather priority probe.
``dma_addr_map`` and the transaction records
   Address map; ``dma_rd_txn`` with ``dma_rd_req`` and ``dma_gat_frag``, ``dma_gat_pkt``,
   ``dma_wr_txn`` with ``dma_wr_req`` and ``dma_sc_req``, ``dma_sc_plan``.
``dma_test`` and ``dma_test_<name>``
   The tests, one per file.

Stimulus
--------

Read clients (descriptor, context cache, key unit)
   Requests of 1 to 4096 bytes (short, medium, long, exactly 4096, 64- and 128-byte records),
   starting unaligned, bus-aligned, 64-byte aligned, or placed to cross a 1 KB or a 4 KB
   boundary, in two 16 MB read regions, one low and one in the top 4 GB of the 48-bit space.
   At most ``max_out`` requests without their last response beat; random idle cycles; random
   ``ready`` on the response channel.
Gather streams (request and response)
   Packets of 1 to 6 fragments, each inside one 4 KB page (anywhere, bus-aligned, or ending on
   the page boundary), err-marked fragments (``err_pct``), zero-length packets (one fragment of
   length 0 with ``first`` and ``last``, some with ``err``), random gaps between fragments and
   random ``ready`` on the payload channel.
Write clients (context write-back, completion)
   Requests with random data: mostly 128-byte lines on 128-byte boundaries (context) or 32-
   and 64-byte records (completion), otherwise any length 1 to 4096 at any address; a dense 16
   KB region makes neighbouring writes share bus beats. Data beats packed from lane 0, lanes
   past the end filled with random bytes, random gaps, offered after the request was taken
   (``+wd_early=1``: already while the request is offered).
Scatter ports (responder, requester RX)
   The agent allocates RX buffer frames (1 to 4352 bytes) and plans 1 to 4 scatters per frame
   at random offsets and lengths inside it (some zero-length), ``free`` on the last; some
   frames end with an extra zero-length scatter carrying ``free``, some consist of one
   zero-length scatter with ``free``. Two frames are open at a time per port and their
   scatters interleave. Destinations are in the write regions.
Addresses
   The allocator keeps in-flight reads (requests and fragments, including err-marked ones) on
   distinct 64-byte lines and in-flight writes and scatters on distinct bytes, from the cycle
   a transaction is offered to its last response beat or its completion; so every AXI read
   burst and every strobed write byte belongs to exactly one transaction. Read regions are
   never written.

AXI4 memory model
   Sparse byte store; per-burst random latency (AR to first R beat; last W beat to B); R beats
   of different IDs interleaved and bursts answered out of order; B responses in random order;
   random ``arready``, ``awready``, ``wready`` and gaps on R. By default ``wready`` is high only
   while an AW burst awaits its W beats; ``+w_early=1`` also takes W beats before their AW
   handshake. SLVERR and DECERR by address range (4 KB error pages, a hash of the page number
   under a per-mille rate) and by schedule (each burst with a per-mille probability); a read
   burst with an error answers it on all its beats, on its last beat, from a random beat on or
   on one beat, with random data on error beats. Write data is stored also for bursts answered
   with an error. Reset drops every burst.

RX buffer model
   Frames whose byte ``o`` is a function of handle, generation and ``o``; reads taken with a
   random ``m_rxb_rd_ready``, data returned in order with a random latency and no ready.

Reference model and checks
--------------------------

The reference model (``dma_ref_model``) holds the expected memory image: the background
pattern (a fixed function of the address) plus every completed write and scatter, byte-exact.
Expected read data comes from this image. The scoreboard checks:

Reads
   * Every AR burst lies inside the bus-aligned extent of exactly one in-flight read
     transaction, never touches an err-marked gather fragment and requests no beat twice.
   * Before a request's or packet's last beat, every beat of its extent was returned on R.
   * Read client responses, in request order per client: ``ceil(len/KEEP_W)`` beats, the tag,
     ``last`` on the last beat only, data from lane 0 equal to the image with zero lanes past
     the end, and ``err`` on every beat from the one holding the first byte of the first burst
     that returned SLVERR or DECERR to the last (data is not compared on beats with ``err``).
   * Gather packets, in order per stream: the fragments' bytes concatenated from lane 0 of the
     first beat, zeros for err-marked fragments, bytes of AXI beats answered with an error not
     compared, zero lanes past the end; ``keep`` all ones but on the last beat, where it is
     contiguous from bit 0; ``last`` on the last beat only; ``err`` on the last beat only, set
     iff a fragment was marked or a burst of the packet returned an error. A zero-length packet
     produces no beat.
Writes and scatters
   * Every strobed W byte belongs to one in-flight write and carries its data (client data, or
     the RX buffer frame's byte at the scatter's offset); a burst carries bytes of one request
     only; no byte is written twice.
   * Completions in request order per client with the request's tag, only after each byte of
     the request was written and every burst that carried them has its B (the B may be in the
     same cycle), ``err`` iff a burst returned SLVERR or DECERR. A zero-length scatter
     completes with ``err`` 0 and writes nothing.
   * At the end the memory model's store equals the expected image on every byte of every line
     written; bytes of writes dropped by a reset are don't-care.
Scatter numbering and retirement
   * ``m_sX_seq`` at each acceptance equals the count of scatters accepted since reset (mod
     2**16), across both ports in acceptance order; at most one scatter per cycle.
   * ``m_scat_retire`` never moves back, never passes the count, and never passes a scatter
     whose writes are not all answered (checked every cycle); it reaches the count at the end.
RX buffer
   * A read names an allocated frame, a beat-aligned offset and a beat that an accepted,
     unreleased scatter of that frame needs.
   * A release names a frame with an accepted scatter carrying ``free``, with no read of the
     frame outstanding and every beat of every accepted scatter of the frame returned (the
     release may come in the cycle of the last data beat). Every frame with ``free`` accepted is
     released by the end.
After reset
   In the first cycle after each reset: no ``valid`` on AR, AW, W, RX reads, frame release,
   read responses, gather payload or completions; sequence numbers, retirement pointer, gauges
   and ``ev_pulse`` zero.

Protocol assertions
   ``omr_dma_tb_axi_chk``: AR, AW, W held with their payload until ready; INCR, full-width
   size, bus-aligned address, at most 1 KB, not crossing 4 KB; ``arcache``/``awcache``
   ``0011``, ``arprot``/``awprot`` ``000``; read IDs below AXI_RD_OUT and write IDs below
   AXI_WR_OUT, distinct among outstanding bursts; at most AXI_RD_OUT reads and AXI_WR_OUT
   writes outstanding; ``wlast`` on the last beat of each burst by AW order (also when W runs
   ahead of AW); read beats requested and not yet returned never above ROB_BYTES; and the
   memory model's own R and B held until ready. ``omr_dma_tb_hold_chk``: the three read
   response channels, the two gather payload channels and the RX buffer read channel held with
   their payload until ready. The bound checkers of ``rtl/dma`` and of the common cells are
   compiled in as well.

Events and gauges
   ``ev_pulse`` is seen one cycle after its event: bits 0 (AR handshake), 1 (AW handshake), 12
   (scatter accepted) and 15 (frame released) are checked cycle by cycle; bit 3 (B with
   SLVERR/DECERR) cycle by cycle with ``+ev_b_strict=1``, otherwise by its total at the end
   and never ahead of the B responses; bit 2 by its total (read bursts that returned an error);
   bits 7 to 9 by their totals (AR bursts of each read client); bits 10 and 11 between the
   stream's AR bursts and those plus the 1 KB windows of its err-marked fragments; bits 13 and
   14 by their totals (write requests taken). ``rd_outstanding`` and ``wr_outstanding`` are
   compared every cycle with the bursts from the cycle after their address handshake to the
   cycle after their last R beat or B.

Cover points
------------

Printed at the end as ``COVER <name> <count>``: read client responses and gather packets with
``err`` per client, completions with ``err`` per write client and scatter port, err-marked
fragments, zero-length packets and multi-fragment packets per stream, transfer shapes per
client (unaligned start and end, crossing 1 KB, crossing 4 KB, 1 byte, 4096 bytes), unaligned
scatter sources, zero-length scatters with and without ``free``, frames released with only a
zero-length scatter, R beats interleaved and out of order, B out of order, W before AW, cycles
with AXI_RD_OUT or AXI_WR_OUT bursts outstanding, ROB-full, read-ID and write-ID stall events
(bits 4 to 6), the largest retirement lag, sequence-number wrap, reset under traffic, write data
offered before its request was taken. A test fails when its scenario's cover points were not
reached (listed per test below). The test plan's cover points for the DMA engine, ROB full and
error responses, are ``ev_rob_full_stall_cycles`` and the ``*_with_err`` counters.

Tests
-----

Each test runs in both configurations (``_enc`` and ``_boot`` lines, distinct seeds).

==================  ========================================================================
test                what it does (scenario cover points it needs)
==================  ========================================================================
``random``          every client at once, random backpressure, memory latency 1 to 200
                    cycles, interleaved and out-of-order R, random weights
                    (R interleave, B out of order)
``random_err``      ``random`` with error pages and scheduled errors on reads and writes
                    (``err`` seen on every read client, gather stream, write client and
                    scatter port)
``rob_full``        4 KB reads from every read client and gather stream against 400 to 800
                    cycles of latency (ROB-full stall events)
``rd_id_full``      short reads, up to 32 per client, against 300 to 600 cycles of latency
                    (AXI_RD_OUT reads outstanding, read-ID stall events)
``rd_err``          many read errors of every kind, 15% err-marked fragments
                    (5 of each ``err`` kind per client)
``wr_err``          many write errors on context, completion and scatter writes
                    (5 completions with ``err`` per client and port)
``gat_prio``        both gather streams kept full; a request-stream AR burst while the
                    response stream has waited 8 cycles or more is a failure (response stream
                    backlogged 1,000 cycles, both 100 cycles)
``scat_retire``     scatters and completion writes with B after 100 to 600 cycles
                    (retirement lag of 8, B out of order)
``scat_zero``       zero-length scatters with and without ``free``, then 70,000 zero-length
                    scatters so that the 16-bit numbers wrap (zero-length cover points,
                    sequence wrap)
``reset``           random traffic with some errors, three resets of 2 to 20 cycles at random
                    cycles (three resets with traffic in flight)
``perf_gather``     gather throughput, see Measurements
``perf_scatter``    scatter throughput, see Measurements
``w_early``         ``random`` with ``+w_early=1``
``addr_bit31``      ``random`` with ``+addr_bit31=1``
``wd_early``        ``random`` with ``+wd_early=1``
``ev_b_err``        ``wr_err`` with ``+ev_b_strict=1``
==================  ========================================================================

Measurements
------------

Measured by ``make test TESTS='dma_perf_*'`` and printed as ``MEASURE <name> <value> <unit>``.
The memory is always ready (``arready``, ``awready``, ``wready`` high, read data in AR order
after a fixed 30 cycles, B two cycles after the last W beat), the clients always ready and the
RX buffer always ready with a two-cycle latency. A figure is the payload bytes over the cycles
from the first to the last payload beat (gather) or W beat (scatter) of the phase.

* ``gather_req_4k_bytes_per_cycle``, ``gather_rsp_4k_bytes_per_cycle``: each stream alone,
  200 packets (``+perf_pkts``) of one 4 KB fragment on a page boundary.
  ``gather_both_random_bytes_per_cycle``: both streams at once with random fragments, their
  bytes over the cycles from the first to the last payload beat of either (reported, not
  judged). The AXI R beats per cycle of each phase are reported beside them.
* ``scatter_4k_bytes_per_cycle``: both ports, 4 KB scatters from offset 0 to 4 KB aligned
  destinations.

Target at enclosure-100g (requirements, line rate): one 64-byte beat per core_clk cycle, 64
bytes per cycle; the enclosure tests pass at 99% of it or more (the 1% allows for the edges of
the window). The requirements set no throughput target for boot-25g; its figures are reported
and not judged.

Interpretations of the specification
------------------------------------

Where the specification leaves a point open, the bench takes the reading below.

* Sequence numbers and the retirement pointer start at zero after reset; at most one scatter
  is accepted per cycle (the sequence number is one register shown on both ports).
* A read client's ``err`` is set "from the first errored burst on" from the output beat that
  holds the first byte of the lowest-addressed burst of the request that had SLVERR or DECERR
  on any beat; the data of beats with ``err`` is not compared.
* Bytes that came from an AXI beat answered with an error are not compared in gather payload;
  err-marked fragments must give zeros.
* A zero-length gather packet with ``err`` set produces no data beat, so its mark is not
  visible.
* A write completion and the retirement pointer may count a burst whose B handshake happens in
  the same cycle; a frame release may come in the cycle of its last read data beat.
* The AXI reads of a request cover exactly the bus beats holding its bytes, each once; a write
  burst carries the bytes of one request; the strobes cover exactly the destination bytes.
* Read beats requested on AR and not yet returned never exceed ROB_BYTES (reorder space is
  reserved before issue; a beat already returned may have been drained and its space reused).
* The gauges count a burst from the cycle after its address handshake to the cycle after its
  last R beat or its B.
* Event bits 0, 1, 3, 12 and 15 name port events; "registered (one cycle after the event)" is
  read as one cycle after that port event.
* "The response stream has priority at the AXI read port" is read strictly: no request-stream
  burst is issued while the response stream holds a fragment it has not issued. The probe
  counts the response stream as holding one when its fragment channel has waited 8 cycles.
* Write data may be offered after the request was taken (default) or as soon as it is offered
  (``+wd_early=1``); the engine may hold ``wd_ready`` low until it takes the request.
* Reset under traffic resets the memory model, the RX buffer and the clients with the engine,
  which meets the DMA chapter's restriction that no AXI transaction be outstanding at the
  memory side.
* Frames are scattered through one port each, with ``free`` on the last scatter of the frame.

Tests of single rules
---------------------

``dma_gat_prio_enc``, ``dma_gat_prio_boot``
   No request-stream AR burst is issued while the response stream waits: the engine grants the
   request stream only while no response burst waits.
``dma_ev_b_err_enc``, ``dma_ev_b_err_boot``
   ``ev_pulse[3]`` pulses one cycle after a B handshake with SLVERR/DECERR (``+ev_b_strict=1``).
``dma_w_early_enc``, ``dma_w_early_boot``
   W taken before AW (``+w_early=1``): the engine presents W beats of a burst only after its
   AW, also when that AW waits behind another AW, and the bound checker ``omr_dma_chk``
   (``a_w_after_aw``) matches W bursts to AWs in presentation order whichever handshake comes
   first.
``dma_addr_bit31_enc``, ``dma_addr_bit31_boot``
   Addresses with bit 31 set (``+addr_bit31=1``): the bound checker ``omr_dma_split_chk``
   (``a_beats``) takes the lane offset from the low address bits.

Known limits
------------

* By default no read or write address has bit 31 set and the memory model does not take W
  beats before their AW; the ``addr_bit31`` and ``w_early`` tests (Tests of single rules)
  run those cases.
* ``dv/unit/dma/omr_dma_tb.vlt`` waives Verilator's WIDTHEXPAND in
  ``dv/checkers/omr_dma_chk.sv``, which otherwise stops the build.

What the bench does not do
--------------------------

* Read data of memory that writes are changing: the read regions are never written, and
  ordering between the read and write clients is neither specified nor tested.
* The share of grants given by ``cfg_weight``: weights are random and only the traffic under
  them is checked.
* The stall event bits 4 to 6 are counted, not checked; bits 10 and 11 are checked within a
  range; the latency figures of the DMA chapter are not measured.
* EXOKAY responses, requests outside the interface's rules (lengths above 4096, fragments
  crossing 4 KB, zero-length fragments inside a packet) and clients that drop a request.
* SystemVerilog covergroups: coverage is read from the cover counters above; no RTL line or
  branch coverage is collected here.
* Long soak runs: each test checks a few hundred to a few thousand transactions per client
  on one seed.
