Verification environment
========================

The top-level verification environment runs two instances of a configuration wrapper joined by
a link model, each with its own AXI4 memory model, MAC model and firmware agent. It is written
from the specification (*Architecture*, *Unit interfaces*, *Transport format*, *DRAM
structures*, *Register map*, *Integration guide*); no expected value comes from the RTL. It is
layered and class-based on the project's own base classes (no UVM, no factory, phases or
configuration database), one class per file. There is one bench top, ``omr_tb_top``, and one
environment: every top-level test, directed or random, is a class of ``omr_e2e_pkg`` and is
checked by the transaction-level reference model and the end-to-end scoreboard (memory of both
instances, every CQE, every frame sent and every write burst; *Reference model, scoreboard and
coverage* chapter), with the bound AXI4, AXI4-Lite and AXI4-Stream checkers on. This chapter
describes the bench, its models and agents and the directed tests; the reference model
chapter describes the model, the scoreboard and the random and measuring tests.

.. contents::
   :local:

Running
-------

Every top-level test line is in ``dv/e2e/tests.txt``, in the runner's format (``<name> <top>
<file list> [+plusarg ...] [-Ddefine ...]``, or ``<name> pytest <path> [NAME=VALUE ...]`` with
environment variables for the pytest run); ``dv/run_tests.py`` (and so ``make test``) reads it
with every other ``dv/**/tests.txt``. The top-level tests alone::

   make test TESTS='e2e_*'          # directed tests of this chapter
   make test TESTS='rc_*'           # random, error, measuring and reset tests
   python3 dv/run_tests.py --list dv/e2e/tests.txt --tests 'e2e_write*'

Top: ``omr_tb_top``; file list ``dv/tb/omr_tb.f`` (the RTL through ``rtl/omr.f``, both wrappers,
every bound checker through ``dv/tb/omr_tb_chk.f``, the environment, the reference model, the
coverage package and its probe, the tests). ``-DCFG_BOOT`` selects boot-25g; without it the
bench is enclosure-100g. Every top-level line names the same top and file list, so the runner
compiles the bench once per configuration (``build/test/omr_tb_top`` and
``build/test/omr_tb_top-CFG_BOOT``) and all tests of a configuration run on that binary.

Dumps: the runner gives each simulation ``+pcap_dir=build/test/<build>/<test>``, a folder of its
own that it empties before the run; the test writes its two TX dumps there and, at its end, runs
the Python dump check on them (a check that cannot run fails the test). The pytest line
``e2e_tx_pcap`` runs after every simulation and checks the dumps of the simulations its
``OMR_PCAP_TESTS`` names (``e2e_write_multi_enc`` and ``e2e_write_multi_boot``); a missing dump
fails it.

Plusargs of every test: ``+test=NAME``, ``+seed=N`` (every random choice of the environment;
default 1), ``+verbose=N`` (messages up to level N; 3 prints every frame and link decision),
``+max_errors=N`` (errors printed, default 30), ``+max_cycles=N`` (watchdog, core_clk cycles),
``+link_drop_pm``, ``+link_dup_pm``, ``+link_reorder_pm``, ``+link_corrupt_pm`` (the link
model's per-mille rates, default 0), ``+mem_rd_lat``, ``+mem_wr_lat`` (both memory models),
``+pcap_dir=DIR`` (default ``build/test/pcap`` when run by hand), ``+pcap_prefix=P``,
``+pcap_check=0`` (skips the dump check, which then counts as a failed check). Each test's own
plusargs are listed with the test.

Verdict: the run ends with ``TEST PASSED: <n> checks`` (exit 0) when no check failed and at
least one check ran, or ``TEST FAILED: <reason>`` and ``$fatal``. The cycle watchdog prints what the
test was waiting for and, from the scoreboard, per instance the oldest outstanding expected CQE
(its QP and CQ) and the last step of its message's path the monitors saw (doorbell, WQE fetch,
gather read, TX frame, RX frame, scatter write, ACK, receive CQE, requester CQE) with the
message's stamps, then ``TEST FAILED: watchdog``. Every error is printed as ``ERROR
<component>: <message>``; bound assertions print ``%Error`` lines, which the runner also counts
as a failure. Figures are printed as ``MEASURE <name> <value> <unit>``; a test
that measures a target checks it (the measuring tests of the reference model chapter), the
other figures decide nothing.

Clocks and sampling
   core_clk 400 MHz (period 2.5 ns), mac_clk 312.5 MHz (3.2 ns) starting 0.7 ns in, so the two
   never line up; both instances share the two clocks. Every component samples at the rising
   edge of its clock and drives with nonblocking assignments. ``omr_clk_if.cycle`` counts
   core_clk edges from time 0; every stamp in the environment is a core_clk cycle count.

Structure
---------

================  ===========================================================================
folder            content
================  ===========================================================================
``dv/base``       base classes (package ``omr_base_pkg``) and ``omr_clk_if``
``dv/models``     AXI4 memory model, MAC model, link model, frame decoding, pcap writer
``dv/agents``     AXI4-Lite driver and the firmware agent with its objects (QP, CQ, region,
                  WQE, CQE, DRAM allocator)
``dv/tb``         configuration package, interfaces, node and environment classes (package
                  ``omr_dv_pkg`` with models and agents), the unit-boundary stamps and their
                  probe, the DUT shell, the top, file lists
``dv/ref``        reference model, scoreboard, frame checker, tracer (``omr_ref_pkg``)
``dv/cov``        covergroups and their collector (``omr_cov_pkg``)
``dv/e2e``        every top-level test and the registry ``create_e2e_test`` (package
                  ``omr_e2e_pkg``), the test lines ``tests.txt``
``dv/tests``      ``dv/tests/cases``: generated test inputs (malformed RX frames)
``dv/checkers``   ``omr_axi4_chk``, ``omr_axil_chk``, ``omr_axis_chk`` (bound to the wrappers)
``dv/py``         scapy and zlib checks of the TX dumps, the malformed-frame generator
================  ===========================================================================

Compilation order (``dv/tb/omr_tb.f``): ``omr_tb_cfg_pkg``, interfaces, ``omr_base_pkg``,
``omr_dv_pkg``, ``omr_ref_pkg``, ``omr_cov_pkg``, ``omr_cov_ctx_probe``, ``omr_e2e_pkg``,
``omr_tb_dut``, ``omr_tb_lat_probe``, ``omr_tb_retx_probe``, ``omr_tb_top``.

Base classes (``dv/base``)
--------------------------

``omr_seed``
   ``get()``: the test seed from ``+seed=N`` (default 1).
``omr_rng``
   xorshift64* generator: ``new(seed, name)``, ``next()``, ``next64()``, ``range(lo, hi)``
   (inclusive), ``chance(pct)``, ``chance_pm(per_mille)``, ``next_byte()``. Every component
   owns one seeded from the test seed and its full name, so adding a component leaves the
   others' streams unchanged. ``randomize()`` is not used (slow in Verilator).
``omr_report``
   Static counts and the verdict: ``info(src, msg, level)``, ``warning``, ``error``,
   ``check(cond, src, msg)`` (counts a check; an unmet one is an error; returns ``cond``),
   ``measure(name, value, unit)``, ``fatal(src, msg)`` (error and verdict now) and
   ``finish(why_not)`` (prints the verdict; ``$finish`` on a pass, ``$fatal`` on a fail).
   A run with no check fails.
``omr_transaction``
   Base of every item passed between components: unique ``id``, ``created`` time,
   ``convert2string()``.
``omr_channel #(T)``
   FIFO between components: ``put`` (blocks when ``depth`` is set and reached), ``try_put``,
   ``get``, ``try_get``, ``peek``, ``size``, ``wait_empty``.
``omr_publisher #(T)``
   One-to-many broadcast from a monitor: ``subscribe(name)`` returns a new unbounded channel
   that receives every later ``write(item)``. Items are shared: subscribers must not modify
   them (copy first, as the link model does).
``omr_component``
   Base of every component: ``name``, ``parent``, ``full_name()``, ``rng``, ``info``,
   ``warning``, ``error``, ``check``, ``fatal``, the static helpers ``plusarg_int`` and
   ``plusarg_str``, and two methods its owner calls: ``run()`` (started once, runs for the whole
   test) and ``end_check()`` (end-of-test conditions). An owner builds its children in its
   constructor; there are no other phases.
``omr_watchdog``
   ``new(name, parent, clk_vif, limit)``; ``run()`` fails the test after ``limit`` cycles
   (``+max_cycles`` overrides); ``extend(n)``; ``set_note(s)`` says what is awaited, printed
   when it fires; ``add_reporter(component)``: the component's ``report_hang()`` is called when
   it fires (the scoreboard's prints the oldest outstanding work per instance).

Models (``dv/models``)
----------------------

``omr_axi_mem`` (AXI4 memory model, one per instance)
   Subordinate on the instance's ``m_axi_*`` port through ``omr_axi4_if``. Sparse byte memory
   (associative array). Backdoor, taking no time: ``write8``, ``read8``, ``write_bytes``,
   ``read_bytes``, ``fill``, ``write32``, ``write64``, ``read32``, ``read64``,
   ``is_written``. A byte never written reads as ``uninit_val`` (default 0) and is counted in
   ``n_uninit``. Knobs, changeable at any time: ``rd_lat`` (cycles from AR acceptance to the
   first cycle its data may be sent, default 20), ``wr_lat`` (last W beat to B, default 10),
   ``rd_beat_pct`` (read bandwidth: percent of cycles a beat may start), ``w_ready_pct``,
   ``aw_ready_pct``, ``ar_ready_pct``, ``rd_max_pending`` (arready low at that many reads
   pending), ``rd_reorder`` (default on: random pick among the oldest eligible burst of each
   ID, so data of different IDs returns out of order; one ID stays in order),
   ``rd_interleave`` (the same choice on every beat, interleaving bursts), ``wr_reorder`` (B
   out of order across IDs). Errors: ``add_err_range(lo, hi, resp, on_read, on_write)``
   answers every burst touching ``[lo, hi)`` with SLVERR (2) or DECERR (3), on every R beat
   (data zero) or as the B (the memory is then left unchanged); ``rd_err_at[n]`` /
   ``wr_err_at[n]`` give the response of the n-th read or write burst (from 0). Write data may
   precede its AW. A ``core_rst`` of the instance drops every pending burst and keeps the
   memory. Publishers: ``rd_pub`` (each ``omr_axi_burst`` at its AR), ``wr_pub`` (each write
   burst once applied, with data and strobes). Statistics: burst and beat counts, error counts,
   most reads and writes pending.
``omr_mac_model`` (one per instance)
   TX sink on ``m_axis_tx_*``: ``tready`` high on ``tx_ready_pct`` percent of cycles and, with
   ``tx_pace_gbps`` set, paced to that wire rate: a credit of ``tx_pace_gbps`` bits per ns is
   earned per mac_clk cycle (capped at one beat), each beat taken spends its bytes and each
   frame ``ifg_bytes`` more (20: preamble and inter-frame gap; the MAC's FCS is not counted),
   ``tready`` is high while the credit is not negative. Every TX frame is published on
   ``tx_pub`` (``omr_frame``, ``aborted`` set by ``tuser``). RX source on ``s_axis_rx_*``:
   ``send_rx(frame)`` (the link) and ``inject_rx(frame)`` (a test's own frames, the hook for
   malformed frames) queue frames, driven one beat per cycle, or paced with ``rx_pace_gbps``,
   ``rx_gap_cycles`` idle cycles apart (default 1); ``frame.mac_err`` sets ``tuser`` on the last
   beat; each frame driven is published on ``rx_pub``. ``rx_idle()``, ``wait_rx_idle()``.
   Statistics in mac_clk cycles: ``cyc_ready``, ``cyc_ready_idle`` (tready high, tvalid low),
   ``cyc_underrun`` (the same inside a frame), frame and beat counts.
``omr_link_model``
   Joins instance 0's TX to instance 1's RX and back. Per frame, by seed: ``drop_pm``,
   ``dup_pm``, ``reorder_pm`` (held behind the next frame, released after ``hold_cycles``
   mac_clk cycles if none follows), ``corrupt_pm`` (one bit flipped at a byte from
   ``corrupt_from``, default 14). Frames the instance aborted are discarded. ``enabled[d]``
   switches direction d off. Targeted drops, ``add_drop(d, qpn, kind, psn, skip, count)``:
   transport frames from instance d to a destination QPN (-1: any) of a kind (``DROP_DATA``,
   ``DROP_ACK``, ``DROP_NAK``: an ACK frame with another syndrome, ``DROP_ANY``), optionally
   one PSN, the matches after the first ``skip``, ``count`` of them (0: every one);
   ``rule_dropped(i)``, ``rule_seen(i)``, ``end_drop(i)``. A periodic drop,
   ``add_drop_one_in(d, qpn, kind, every, count, skip)``, takes, after the first ``skip``
   matching frames, exactly one of every ``every`` (first copies and repeats alike, in the
   order the link sees them), at a position in each block drawn from the link's seeded
   generator when the block's first frame is seen, ``count`` times at most (0: no limit): an
   exact loss rate at positions fixed by the test seed. ``add_gate`` takes frames the same way but holds
   them until ``release_gate(i)`` delivers them (``gate_held(i)``): the test decides when a
   frame arrives. Every decision is published on ``ev_pub`` (``omr_link_event``: action, the
   frame, copies delivered, corrupted byte), which is what the reference model needs to know
   what the peer received.
``omr_frame``, ``omr_pkt``, ``omr_wire``
   A frame's bytes with stamps (``first_cycle``, ``last_cycle`` in core_clk cycles);
   ``omr_wire::parse(bytes)`` decodes Ethernet, 802.1Q, IPv4, UDP, the transport header,
   payload and trailer into an ``omr_pkt`` with ``ip_csum_ok``, ``udp_csum_ok`` and
   ``crc_ok`` computed from the bytes; ``omr_wire::crc32`` and ``csum16``.
``omr_pcap_writer``
   pcap file (nanosecond timestamps, Ethernet), flushed after each frame.

Firmware agent (``dv/agents``)
------------------------------

``omr_axil_driver``
   AXI4-Lite manager on ``s_axil_*``: ``write(addr, data, strb, resp)``, ``read(addr, data,
   resp)``, ``write32`` / ``read32`` (anything but OKAY is an error), one access at a time,
   ``timeout`` cycles per access (an error). ``last_wr_cycle``: the core_clk cycle on which the
   last write's address and data had both been taken (when a doorbell reached the block).
``omr_fw_agent`` (mirrors ``sw/omr_regs.h``)
   * ``bring_up()``: Integration guide, Bring-up sequence, steps 1 and 2: polls ``STATUS[0]``
     (``status_timeout``), checks ``ID``, ``VERSION`` and ``CFG0..CFG3`` against the
     configuration table, allocates the context table (``NUM_QP + NUM_RAW`` lines) and the key
     table (``key_count`` entries), programs ``MAC_LO/HI``, ``IP``, ``UDP_PORT``, ``TTL``,
     ``TICK``, ``ACK_EVERY``, ``CTX_BASE``, ``KEY_BASE``, ``KEY_COUNT``, ``DMA_WEIGHTS``,
     ``IRQ_MASK`` from its fields, and reads three back. ``enable()``: step 4 (``CTRL[0]``).
   * ``create_cq(cqn, log_n, vec, cq)``: ring of ``2^log_n`` entries, zeroed, then
     ``cq_table_write``. ``poll_cq(cq, cqe, timeout)``: polls the entry at the consumer index
     through the backdoor every ``poll_interval`` cycles until its phase is the expected one,
     consumes it and rings the CQ doorbell; ``cq_peek`` without waiting; ``cq_doorbell``,
     ``cq_arm``.
   * ``register_region(va, n, pd, rights, paged, key_index, tag)``: an ``omr_mr`` with its key
     table entry written through the backdoor; contiguous (va's offset within 4 KB kept) or
     paged (each 4 KB page placed separately, with a page list).
   * ``create_qp(qp, cls)``: rings, the 128-byte context line in DRAM (``omr_qp::context_line``),
     ``QP_CMD`` INVAL, ``sched_queue_setup``, ``QP_CMD`` ACCEPT 1. ``qp_cmd(cmd, qid, data)``
     checks ``QP_STATUS[0]``; ``qp_read_line(qid, line)`` reads ``QP_LINE``.
   * ``post_send(qp, wqe, push, idx)``: the WQE's blocks into the SQ ring at the producer index
     (DRAM, always), with ``push`` its first block through the push window
     (``push_block``: 16 words, then the index word). ``ring_sq(qp)`` writes the SQ doorbell and
     records ``last_db_cycle``. ``post_recv``, ``ring_rq`` likewise for the RQ.
   * ``wait_irq(vec, timeout, got)``: waits for the level and clears the vector in
     ``IRQ_STATUS``.
``omr_irq_handler``
   The agent's interrupt service (one per instance, an environment extension): while a vector
   it serves (``take``) has its level high, it reads ``IRQ_STATUS``, writes the bits read back
   (write one to clear) and arms again every CQ bound to each such vector whose ``rearm`` bit
   is set (CQ doorbell ``+4`` bit 0: a fire disarms the CQs that counted toward it, *Completion
   unit*, Moderation and interrupts); ``arm(cq)``, ``arm_vector(v)``. The CQEs are consumed
   by the CQ's poller (the scoreboard's). It records the cycle each arm doorbell and each
   clear was taken (``arm_cycle``, ``clear_cycle``, ``last_arm``). The reference driver in
   ``sw/`` has no interrupt routine to mirror; the steps are the *Register map*'s.
   * ``rx_drop_counters(cnt)``: the RX parser's counters by name (``drop_reasons`` lists the
     reason names by code).
   * ``classify(addr)``: which firmware structure an address belongs to (for diagnosis).
``omr_qp``, ``omr_cq``, ``omr_mr``, ``omr_wqe``, ``omr_cqe``, ``omr_dram_alloc``
   Firmware's objects. ``omr_qp`` holds the static context fields and the initial values of
   the other groups (``npsn0``, the first PSN sent; ``epsn0``, the first expected; the rest
   zero; ``STATE`` READY; ``TOKENS`` the bucket depth), ``sq_pi`` and ``rq_pi``. ``omr_wqe``
   builds the control and continuation blocks (``add_sge``, ``nblocks``, ``to_bytes``).
   ``omr_cqe::from_bytes`` decodes an entry.

Unit register blocks
   The agent programs three unit blocks from their chapters: the scheduler queue entry
   (*Doorbell scheduler*, Registers: ``QT_QID``, ``QT_DATA`` with burst ``sched_burst``, the
   class and enable, ``QT_CMD`` 1, then read back through ``QT_CMD`` 0 and ``QT_RESULT``), the CQ
   table (*Completion unit*, Registers: staging registers, ``CQ_CMD`` CREATE, then READ to check
   the entry) and the RX parser's counters (*RX parser*, Register block: ``DROP_r`` by reason
   name, ``PASS_REQ``, ``PASS_ACK``, ``PASS_RAW``, ``LOG_COUNT``). It also reads and writes
   four more: the observability counters (*Observability*, Registers: ``ctr_select(i, ev)``
   writes ``SEL<i>``, ``ctr_snapshot`` writes ``SNAPSHOT``, ``ctr_read(i, v)`` reads the 48 bits
   of ``SNAP<i>``), the event ring status (*Completion unit*, Registers: ``eq_status``,
   ``eq_status_clear`` for the W1C ``EQ_STATUS``), the descriptor cache's debug read
   (*Descriptor cache*, Registers: ``desc_dbg_read(rq, cell, slot, limit, ...)`` writes
   ``DBG_CMD``, polls ``DBG_STATUS`` until the result is held, then reads ``DBG_OWN``,
   ``DBG_WIN``, ``DBG_FEND`` and the 16 words of ``DBG_DATA``) and the key unit's
   (*Key and translation unit*, Registers: ``ktu_dbg_read(page, slot, limit, ...)`` writes
   ``ARG`` and ``CMD`` 4 or 5, polls ``DBG_STATUS[0]``, reads the seven ``DBG_DATA`` words);
   both debug reads return the cycles from the command write's completion to the status read
   that showed the result.

Environment (``dv/tb``)
-----------------------

``omr_tb_cfg_pkg``
   The configuration's sizes (``CFG_NAME``, ``DATA_W``, ``NUM_QP``, ``NUM_CQ``, ``MAX_MTU``,
   ``LINK_GBPS`` = 100 or 25, and the rest of the configuration table).
Interfaces
   ``omr_axi4_if``, ``omr_axil_if`` (with ``irq``), ``omr_axis_if`` (one per direction),
   ``omr_rst_if``, ``omr_clk_if``; widths from the configuration package.
``omr_tb_dut``
   One wrapper instance connected by name to the interfaces.
``omr_node``
   Everything attached to one instance: ``mem``, ``mac``, ``axil``, ``fw``, the pcap dump, and
   ``reset(cycles)`` (both resets, released synchronously). Addresses: A (``node[0]``) MAC
   02:00:00:00:00:01, IP 10.0.0.1; B (``node[1]``) 02:00:00:00:00:02, 10.0.0.2. It counts AXI4
   bursts by the firmware structure they touch (``print_traffic``).
``omr_env``
   ``node[2]``, ``link``, ``wd``. ``start()``, ``reset()``, ``bring_up()``, ``enable()``,
   ``wait_core(n)``, ``finish()`` (every ``end_check``, the pcap check, the verdict).
   ``add_extension(component)`` before ``start()`` adds a reference model, scoreboard or
   coverage collector: its ``run()`` is started with the environment and its ``end_check()``
   runs in ``finish()``. The traffic an extension observes: ``node[i].mem.rd_pub`` and
   ``wr_pub`` (AXI4 bursts), ``node[i].mac.tx_pub`` and ``rx_pub`` (frames),
   ``link.ev_pub`` (link decisions); the firmware agents' objects (``fw.qps``, ``fw.cqs``,
   ``fw.mrs``) give the configuration. A scoreboard that must see every WQE posted can wrap
   ``post_send`` in a test base of its own or subscribe once a publisher is added to the agent.

Unit-boundary stamps (``dv/tb``)
   ``omr_tb_lat_probe``, two instances in ``omr_tb_top``, each connected by hierarchical
   reference to one instance's ``omr_top`` (no RTL change), records per core_clk cycle the
   handshakes at the unit boundaries in ``omr_unit_stamps``: doorbell into the scheduler,
   dispatch, the context and WQE responses to the segmenter, the first gather piece, the
   translated gather request, AXI4 AR and R, gather data into the TX frame builder (and its
   last beat), the request descriptor from the RX parser to the responder, the responder's
   context response and the ACK descriptor. ``first_at(node, event, cycle)`` gives the first
   at or after a cycle. The latency test splits its figures with them.

Retransmission probe (``dv/tb``)
   ``omr_tb_retx_probe``, one instance in ``omr_tb_top`` connected by hierarchical reference to
   instance A's ``omr_retx`` (no RTL change), records in ``omr_retx_probe_data`` per queue the
   cycle and deadline of the last link of its retransmit entry into the timer wheel, the cycle
   of its last retransmit expiry offered, the cycle its last ACK descriptor was first offered,
   the cycle of the last timer tick and the wheel's tick count, and counts per queue the
   cycles in which the wheel offers the queue's expiry while an ACK descriptor of the same
   queue is offered (``together(q)``).

Retransmission counts and the loss-free check (``dv/tb``, ``dv/e2e``)
   ``omr_tb_top`` counts, only while instance A's ``core_rst`` is low (before the first reset
   the event registers hold the random initial state), A's request packets, those with the
   retransmission flag, and its requester's NAK sequences, RNR NAKs, retransmit timeouts and
   rewinds (*Requester retransmission*, Events 1, 2, 14 and 6), and per instance the releases
   of ``core_rst`` and ``mac_rst``; it keeps them in ``omr_retx_probe_data`` and prints them at
   the end (``MEASURE a_retx_packets``). ``omr_e2e_lossfree_chk``, which ``omr_tb_top`` adds to
   every top-level test as an extension, checks at the end of a loss-free run that A had no
   NAK sequence, no timeout and no more rewinds than RNR NAKs (the end of an RNR wait is a
   rewind). A run is loss-free when the link model dropped, duplicated, reordered, corrupted,
   gated or did not deliver no frame and no frame was aborted, neither memory model answered a
   burst with an error, no frame was injected into an RX port, no reset came after the first
   and neither completion unit moved a queue to ERROR or reported one broken (its events 7 and
   8, counted by ``omr_tb_top`` by hierarchical reference: a queue in error drops its own
   frames or refuses its peer's, so sequence gaps follow with nothing lost on the link);
   otherwise the log says which of these applied and the check is not made.
   ``+lossfree_check=0`` turns it off and counts as a failed check; ``+lossfree_check=2``
   applies it to any run (used by hand to show that it fails when A retransmits). Only A's
   requester is counted; B's is not.

Directed tests (``dv/e2e``)
---------------------------

Every test extends ``omr_e2e_base`` (reference model chapter), which owns the model, the
scoreboard and the coverage collector; the directed tests below add their own checks from the
specification on top of the scoreboard's.

``omr_test_base``
   ``run_test()``: ``configure()`` (knobs), ``env.start()``, ``env.reset()``,
   ``env.bring_up()``, ``body()``, ``env.drain()`` (until no frame is in flight on either MAC
   port for 200 cycles), ``env.finish()``. Channels ``tx[i]`` and ``rx[i]`` gather
   every frame sent by and driven into instance i from the start. Helpers: ``connect_qps``
   (a QP on each side, crosswise remote QPN, MAC, IP and PSNs), ``fill_random``,
   ``compare_va``, ``check_guard``, ``wait_cqe`` (an error and a diagnosis on a time-out),
   ``drain``, ``diagnose`` (per instance, AXI4 bursts by structure and frame counts: where
   traffic stopped). It is the root of ``omr_e2e_base``; no test extends it directly. A new
   test: a class in ``dv/e2e``, one include in ``omr_e2e_pkg``, one case in
   ``create_e2e_test``, a line in ``dv/e2e/tests.txt``.

``omr_e2e_write`` (``+test=write``)
   RDMA Writes on QP 5 of A to QP 9 of B, MTU ``+mtu_code`` (default 1024 bytes), ``+len`` bytes
   (default 200), ``+writes`` messages (default 2: the first with its WQE in DRAM only, the
   others with the first block pushed and the context hot from the first), ``+sges=2`` (the
   source split over two regions), ``+unaligned=1`` (source and remote addresses off any 64-byte
   boundary), ``+pace=1`` (both MACs paced, TX and RX, at the configuration's port rate),
   ``+viol_msg=M`` (message M's first SGE uses the key of a region without local read; its CQE
   must carry its work request id and SQ index with status ``OMR_ERR_LOC_PROT``, none of its
   payload may reach B, and the test ends there; the model predicts the same, with the QP error
   event). The connection is told to the model and every WQE posted to it; the scoreboard polls
   both CQs and the test takes A's CQEs from the scoreboard as they match. Checks per message,
   beside the scoreboard's: the CQE on A (work request id, byte count, QPN, opcode write,
   status 0, SQ index); B's destination bytes equal A's source and 64 guard bytes on either side are
   untouched; A's frames, each checked against the packet its PSN names (opcode
   FIRST/MIDDLE/LAST or ONLY, destination QPN, the packet's own remote address, rkey, message
   length, payload), with every PSN of the message present; on a loss-free link also exactly
   ``ceil(len/MTU)`` frames in PSN order from the QP's first PSN, ack request on the last packet
   only, and B's only frame an ACK; B's ACK of the last PSN (QPN, syndrome 0); no CQE on B. With
   link impairments (``+link_*_pm``) retransmitted frames are legal and only those loss-free
   extras are relaxed. Measures, in core_clk cycles, ``doorbell_to_tx_<config>`` (pushed
   single-packet messages, context hot: doorbell taken to A's first TX beat;
   ``doorbell_to_tx_<n>pkt_<config>`` for longer messages) and ``rx_to_ack_<config>`` (last RX
   beat of the message at B to the ACK's first TX beat, on a loss-free link only;
   ``rx_to_ack_cold_<config>`` for a single-packet first message, whose context misses at B).
``omr_e2e_rx_malformed`` (``+test=rx_malformed``)
   Frames from ``dv/tests/cases/malformed_rx_<config>.txt`` injected into B's RX port (link
   off), each to be dropped with its reason, and a valid Write last. The model knows B's QP 9
   and its peer QP 5 (in the model only), B's 64 KB region (to stay unchanged) and the valid
   frame's payload (``expect_placed``): the scoreboard checks every write burst, B's ACK and
   the region at the end. Checks: each ``DROP_r`` moved by its frames' count and no other moved,
   ``PASS_REQ`` by one and ``LOG_COUNT`` by the number of drops; the valid frame's payload is in
   B's memory and B sent exactly one frame, its ACK; no dropped frame's payload reached memory.
   Then the link is switched on and a 3000-byte Write in two SGEs runs on a connection of its
   own (a CQE to expect and compare).

``omr_e2e_raw_rx`` (``+test=raw_rx``, ``+kind=rx`` or ``indir``)
   Raw frames from ``dv/tests/cases/raw_<kind>_<config>.txt`` (written by
   ``dv/py/gen_raw_rx.py``) injected into B's RX port (link off), in phases of their own
   steering configuration (key, ``HASH_CTRL``, indirection table). For every frame the model's
   steering (``omr_ref_raw_steer``, SystemVerilog, from the RX parser chapter) and the case
   file's values (``dv/py/rss_ref.py``, Python) must agree on drop reason, raw queue, hash and
   check bits; the model predicts each delivered frame's placement into its raw queue's oldest
   receive WQE and its RAW_RECV CQE (``add_raw_queue``, ``raw_frame``), which the scoreboard
   compares, hash and check bits included. Checks: every ``DROP_r``, ``PASS_RAW``, the steering
   counters and ``RAW_BAD`` moved by the expected counts; one delivered frame sent again to a
   raw queue whose receive WQEs are used up is dropped by the responder (observability counter
   0 on the responder's raw-drop event moves by one). With ``+kind=indir`` the table is
   rewritten while frames of the entries it does not change flow. Then a Write on a connection
   of its own, as in ``omr_e2e_rx_malformed``.

``omr_e2e_raw_tx`` (``+test=raw_tx``)
   Raw frames from ``dv/tests/cases/raw_tx_<config>.txt`` (``dv/py/gen_raw_tx.py``) posted on
   several of A's raw SQs, with and without checksum flags and an 802.1Q tag, in one or two
   SGEs. The model writes the asked checksums itself (``omr_ref_raw_steer::tx_offload``; it
   must agree with the case file's expected frame from ``dv/py/rss_ref.py``) and predicts each
   frame (``raw_send``): the packet checker matches every frame A sends against the
   predictions whole, every prediction must be met, and each signaled WQE's RAW_SEND CQE is
   compared by the scoreboard. A side file beside A's dump lists the expected frames for the
   pcap check (``dv/py/raw_tx_check.py``, scapy: asked checksums valid). As each RAW_SEND CQE
   is polled the frame's source buffer is overwritten, so a CQE written before the gather read
   the frame would show as a wrong frame.

Test lines (``dv/e2e/tests.txt``)
   ``e2e_write1`` (one packet, 2 messages), ``e2e_write_multi`` (several MTUs, unaligned, two
   SGEs), ``e2e_write_paced`` (the same with paced MACs), ``e2e_rx_malformed``,
   ``e2e_write_viol`` (3000-byte Writes, the second with a local read violation),
   ``e2e_write_drop`` (three multi-packet Writes, the link dropping 20% of frames) and
   ``e2e_write_reorder`` (the same with 30% of frames reordered and 20% duplicated); each with
   ``_enc`` (enclosure-100g, MTU 4096 for the multi-packet lines) and ``_boot`` (boot-25g, MTU
   1024); ``e2e_write_drop`` bounds its run with ``+max_cycles``; ``e2e_tx_pcap`` and
   ``e2e_rx_cases_current`` (Python).

``omr_e2e_rnr`` (``+test=rnr``), ``omr_e2e_retx_drop`` (``+test=retx_drop``), ``omr_e2e_ack_expiry`` (``+test=ack_expiry``)
   Requester retransmission tests; each file's header gives its plan and its checks from the
   *Requester retransmission* and *Transport format* chapters. ``rnr``: a Send posted before
   its receive WQE while other connections run (``rc_rnr_*``: posted after 10,000 cycles, the
   Send resent after each RNR delay; ``rc_rnr_exhaust_*``: never posted, RNR_LIM 2, the QP to
   ERROR with ``OMR_ERR_RNR_RETRY``). ``retx_drop``: the link model's targeted drops of one
   connection's last data packet (``rc_drop_last_*``), the ACK of its last PSN
   (``rc_drop_ack_*``), a middle packet and the NAK sequence for it (``rc_drop_nak_*``), each
   recovered by the retransmit timer, or of every frame to its responder while 16 other
   connections run (``rc_retry_exhaust_*``: RETRY_LIM 3, the QP to ERROR with
   ``OMR_ERR_RETRY``, then flush CQEs). ``ack_expiry`` (``rc_ack_at_expiry_*``): a link gate
   holds each one-packet Write's ACK and releases it, from the retransmission probe's deadline
   and tick cycles, so that it reaches the unit in the cycle the wheel offers the expiry; the
   probe's count of such cycles is printed and must be above zero.

``omr_e2e_sr_replay`` (``+test=sr_replay``)
   Requester replay on a selective-repeat queue (*Requester retransmission*, ACK and NAK
   processing and Retransmit timer; *Responder*, Selective repeat). Connection 0's requester
   sends one Write of 8 packets (MTU 1024, 8,000 bytes) beside two other connections' Writes
   and Sends; ``+sr=1`` sets SR_MODE on both QPs of every connection. The link model's
   targeted drops take first copies, by ``+mode``: ``mid`` packet 3, ``last`` packet 7,
   ``nak`` packet 3 and B's first NAK, ``ack`` B's ACK of packet 7, ``two`` packets 2 and 5.
   From A's TX frames and B's ACK frames the test checks which packets A sent again: with
   SR_MODE, exactly the dropped one (``mid``, before a timeout could fire; ``two``, packets 2
   and 5 once each), or, on a timeout (``last``, ``nak``, ``ack``, no sooner than TIMEOUT - 1
   ticks after the Write's first packet), exactly the oldest packet no ACK or NAK that reached
   A had acknowledged (packet 7, packet 3, packet 0 or later); with SR_MODE clear (``mid``
   only, the Go-Back-N sibling) packet 3 and every packet after it that A had sent before
   packet 3's second copy, none before it. B's NAK sequences must be one per gap (``mid`` and
   ``nak``: packet 3; ``two``: packet 2, then packet 5), none for ``last`` and ``ack``; no
   packet is sent more than twice; each rule dropped exactly one frame. Where the chapters do
   not say which packets a timeout resends on a selective-repeat queue, the test expects what
   a user of a production RNIC expects: nothing the responder already holds. Lines:
   ``rc_sr_replay_mid``, ``rc_sr_replay_mid_gbn`` (SR_MODE clear), ``rc_sr_replay_last``,
   ``rc_sr_replay_nak``, ``rc_sr_replay_ack``, ``rc_sr_replay_two``, each ``_enc`` and
   ``_boot``.
   With ``+counts=1`` (lines ``rc_sr_counts_two_enc``, ``rc_sr_counts_nak_boot``,
   ``rc_sr_counts_mid_gbn_boot``) the test also reads A's context line of connection 0's QP
   (``QP_CMD`` READ) at the end and checks the per-QP counts (*Requester retransmission*,
   Selective repeat, ACK and NAK processing: RETX_COUNT one per rewind or one-packet replay,
   NAK_COUNT one per NAK received) against the link model's drops: RETX_COUNT equals the data
   frames plus the ACK frames its rules dropped (each loss recovered by exactly one replay or
   rewind in these modes; a dropped NAK adds none, the packet it named being resent once by
   the timer), NAK_COUNT equals B's NAK sequences to the QP less the NAK frames dropped.
``omr_e2e_ack_stall`` (``+test=ack_stall``)
   ACKs while the responder's scatter is stalled (requirements, Ordering: ACKs never wait behind
   request data). Eight connections, Writes both ways (0 to 3 from A to B, ``+msgs`` (3) each
   of up to two MTUs; 4 to 7 from B to A, four to eight MTUs); B's memory holds the write
   response of every burst into B's destination regions ``+stall`` (4,000) extra cycles. The
   bounds come from the specification. The ACK path: the ACK leaves the responder's tail once
   the packet's last scatter is taken by the DMA engine (*Responder*, Latency and throughput),
   not after its write response, so an A-to-B Write completes at A within half the stall after
   its last packet's last copy left A while every scatter request fits the DMA engine's ring of
   ``AXI_WR_OUT`` write requests (*DMA engine*, Request ring: an entry is held until the write
   responses of its bursts): enclosure-100g, 32 entries against the test's 24 or fewer A-to-B
   packets, keeps this bound. When the packets outnumber the ring (boot-25g, 8 entries), a
   scatter request waits for an entry and so for held write responses: the bound becomes half
   the stall plus ``ceil((RXBUF_BYTES / 256) / AXI_WR_OUT)`` rounds of stall plus write latency
   (B's RX buffer holds at most one frame per 256-byte block, each a scatter request ahead;
   boot-25g: 4 rounds, 18,040 cycles). Recovery: a frame that finds B's RX buffer without a
   free block is dropped as BUF_FULL (*RX parser*, by design) and resent by A's retransmit
   timer (*Requester retransmission*, Retransmit timer: re-armed to now + TIMEOUT ticks on each
   ACK or NAK that moves the queue), so every packet A sends again must leave within TIMEOUT +
   2 ticks (the wheel's slot and the tick in progress) of the later of its previous copy and the
   last ACK or NAK of its queue that reached A before it, plus the port time of A's other frames
   in between. Also checked: every A-to-B Write acknowledged and completed, the held range hit;
   printed: the ACK latencies (``MEASURE e2e_ack_stall_ack_{mean,max}``), the resends with the
   worst gap and B's RX drop counters. Lines ``rc_ack_stall_enc``, ``rc_ack_stall_boot``.
``omr_e2e_read_nak_order`` (``+test=read_nak_order``, ``+mode=read|write``)
   A NAK at the tail of a queue must not overtake that queue's read responses (*Responder*,
   Read requests, Table: the reason for the per-queue order of the responder's answers; a NAK
   of PSN n tells the requester that every PSN before n is done). On connection 0, after two
   completed Writes: a Read of ``+rsp_pkts`` (16) MTUs whose source data reads B's memory
   model delays by ``+hold`` (1,500) cycles, then, rung with it, a packet the responder's tail
   refuses: ``read``, a one-response Read whose last byte lies past its region (refused at
   acceptance, NAK access); ``write``, a one-packet Write with a wrong rkey tag (NAK access);
   two Writes behind it (flushed); background traffic on the other connections. Checks,
   besides the model's (the first Read complete with its data, the refused WQE with
   ``OMR_ERR_REM_ACC``, the two behind it flushed, both QPs to ERROR): at A's RX port the NAK
   access of the refused PSN arrives after the first copy of every read response of the Read
   before it (the first response still missing when it arrived is printed); exactly one NAK
   access for the connection; the hold acted. Lines ``rc_read_nak_order_read_*``,
   ``rc_read_nak_order_write_*``, both configurations.
``omr_e2e_sr_send_all`` (``+test=sr_send_all``)
   Selective repeat for every Send (*Architecture*, Paths, Retransmission: the responder of a
   selective-repeat queue places every packet of its 128-PSN window out of order, Sends of later
   messages included, and completes them in MSN order). ``+qps`` (8) connections with SR_MODE
   set, ``+msgs`` (48) one-packet messages each (1 byte to one MTU; Sends, Sends with
   immediate, ``+wr_pct`` (25) percent Writes with immediate), receive WQEs posted first, at
   most ``+outstanding`` (4) in flight per connection and 50 to ``+gap`` (400) cycles between
   posts (a light load: B's RX parser must drop nothing, checked); ``+psn_wrap=1`` starts the
   requesters a few PSNs below 2^24. The link's periodic drop takes one of every
   ``+drop_every`` (100) of A's data frames. Checks: receive CQEs in MSN order and after their
   packets arrived (``omr_e2e_sr_cqe_mon``); for every PSN the copies A sends are one plus the
   copies the link dropped (so a Send behind a gap is never resent), the first violation
   printed with its cycle and, with ``+stop=1`` (default), ending the test there (without the
   feature each unmarked packet costs a retransmit timeout); at least one drop. The deferred
   completions in flight per queue are taken to fit the responder's pool (at most
   ``+outstanding`` messages per queue). Not covered: an MSN wrap inside the window (the
   firmware agent writes no initial MSN into the context, and a wrap takes 2^24 messages).
   Lines ``rc_sr_send_all_enc``, ``rc_sr_send_all_wrap_enc``, ``rc_sr_send_all_boot``.
``omr_e2e_cold_key_idle`` (``+test=cold_key_idle``)
   Hot QPs' TX idle during cold key walks and a payload-against-header frame checker
   (*Architecture*, Targets and their measurement: a key walk of one QP at 2,000-cycle memory
   while 64 other QPs send 4 KB Writes with key hits, those QPs' TX idle under 3%; Ordering:
   key results leave per QP). ``+hot`` (64) connections send ``+per`` (4) 4 KB Writes each
   from one source region whose key a warm-up Write per connection has cached, MACs paced,
   A's scheduler burst ``+burst`` (2) packets so that the cold connections are dispatched within
   a round of the hot ones (with the default 16 a hot SQ goes in one dispatch and the cold ones
   come after all hot work);
   once a tenth of the hot frames has left A, ``+cold`` (1) connections each post a 4 KB
   Write from a region of its own whose key entry A's memory answers ``+walk_lat`` (2,000)
   cycles late (``+rand_walk=1``: each drawn from ``+walk_min`` 200 to ``+walk_max`` 3,000).
   TX idle by the first target's definition (``omr_e2e_tx_idle_mon``; the work pending is the
   hot connections' packets, a cold Write sent inside the window counting as one of them, so
   pending may end up to ``+cold`` - 1 frames early) over the window from
   the AXI4 read address handshake of the first cold key entry read (the walk's memory read,
   seen on A's memory model) for the longest walk latency: ``MEASURE
   cold_walk_tx_idle_pct_<cfg>``, under 3% checked at enclosure-100g, printed at boot-25g; hot
   work must still be pending at the window's end. Frame checker: the test writes every
   source byte of a tagged Write as a pattern of its own (8-byte words ``{A5, connection,
   message, word offset, 5A}``), and every data frame A sends for one must carry at each
   payload byte the pattern of the connection its destination QPN names and of the message
   and offset its PSN names (a payload paired with another packet's header shows as that
   packet's tag, printed). Each cold Write must wait at least its walk latency and its key
   entry must be read late. Lines ``rc_cold_key_idle_enc`` (one cold QP, 2,000 cycles),
   ``rc_cold_key_frames_enc`` and ``rc_cold_key_frames_boot`` (four cold QPs, random walk
   latencies).
``omr_e2e_perf_send`` (``+test=perf_send``)
   64-byte Sends at the responder (*Architecture*, Targets and their measurement: 64-byte
   Sends over 256 QPs with receive WQEs in their descriptor cells, at least one Send taken per
   5 core_clk cycles, receive CQEs in MSN order per QP). ``+qps`` (256) connections, ``+sends``
   (8) 64-byte Sends each per phase, MAC always ready; B posts and rings every receive WQE of a
   phase before A posts the phase's Sends in DRAM and rings once per connection. The rate is
   taken at B's unit boundary from the RX parser to the responder (``omr_unit_stamps`` RXREQ:
   request descriptors the responder takes), 10th to 90th percentile of the phase, per
   descriptor; A's data frame rate over the same percentiles is printed beside it (B cannot
   take Sends faster than A sends them). ``MEASURE send64_core_cycles_per_send_<cfg>``, at most
   5 checked (``rc_perf_send_enc``). With ``+slow_rq=1`` (``rc_perf_send_rq_enc``) a second
   phase follows with connection 0's RQ ring at B read ``+rq_lat`` (2,000) cycles late: ``MEASURE
   send64_core_cycles_per_send_slow_rq_<cfg>`` and the ratio of the base rate to it,
   ``send64_slow_rq_rate_ratio_<cfg>``, at least 0.90 checked (the other QPs' rate within 10%;
   the slow connection's Sends are 1 in ``+qps`` of those counted). MSN order of receive CQEs
   and the data are the scoreboard's and the model's.
``omr_e2e_err_evq`` (``+test=err_evq``), ``omr_e2e_err_counters`` (``+test=err_counters``)
   Error tests on ``omr_e2e_err_base`` (*Reference model, scoreboard and coverage*, End-to-end
   tests), each file's header giving its steps. ``err_evq`` (``rc_err_evq_wr_*``, ``+resp=slverr``
   or ``decerr``): the first write of A's event ring slot 0 is answered with the error; a
   descriptor fetch error on one connection raises the QP error event whose write fails, one
   on a second connection raises the next. Checks from the *Completion unit* chapter (Async
   event ring; Error sources, event entry write): ``EQ_STATUS[1]`` set and ``[0]`` clear, slot 0
   never written, the next event in slot 1 (the producer index moved past the lost entry), the
   ring's vector (``IRQ_STATUS``) not fired for the failed entry and fired for the next,
   ``EQ_STATUS[1]`` sticky until written with 1, and on A's counters error event 11 once,
   completion unit event 11 once, event 7 twice and error event 1 twice; the scoreboard skips
   the lost slot (``eq_lost``: it must stay unwritten and its event is one the model predicted)
   and checks every other event, the two QPs' errors and flushes, and the 16 background
   connections' CQEs and data, half of them on A's CQ 0 with the failing QPs and half on CQs 2
   and 3. ``err_counters`` (``rc_err_counters_*``): 25 counters of both instances on every
   error source's event (the completion unit's error events 0 to 11, its events 7, 8, 9 and
   11, key unit events 5 and 6, descriptor cache event 8, responder events 8 and 11,
   requester retransmission events 3 and 15, DMA engine events 2 and 3); one local protection,
   remote access, remote invalid, retry-exceeded, descriptor fetch, gather, CQE write and
   context fill error at once, each on its own connection, then a snapshot checked against the
   injected counts (exact where the chapters fix the number of reports, a range where they
   leave it open: the TX frame builder may report the local protection error's marked frame
   too, and the segmenter's report of a failed context read may reach the error controller;
   the DMA error events against the memory model's count of bursts it answered with an error)
   and the error controller's balance (reports taken equal queues to ERROR plus queues broken
   plus reports dropped); a second round of two errors, counted from zero; a quiet third
   snapshot of zeros.
``omr_e2e_dbg_desc`` (``+test=dbg_desc``), ``omr_e2e_dbg_key`` (``+test=dbg_key``)
   Debug reads under traffic through the units' own register blocks (``rc_dbg_desc_*``,
   ``rc_dbg_key_*``). ``dbg_desc``: every slot of the SQ cell of each of A's QPs and of the RQ
   cell of each of B's QPs, read while Writes and Sends of one- and two-block WQEs run (the
   Writes without immediate, since B's receive WQEs are sized one per Send; ``+write_imm=1``,
   line ``rc_dbg_desc_wimm_boot``, makes 30% of them Writes with immediate, so Sends land in
   receive WQEs too short for them and the model's predicted errors and RQ flushes run under
   the reads); a
   valid record owned by the queue has a window of at most SLOTS blocks and each cached
   block equals the block firmware wrote at its index (kept by the test at post time); at
   least one block per connection compared under traffic. ``dbg_key``: the key cache slot of
   every region and every page cache slot of both instances during and after Writes from
   contiguous and paged regions into contiguous and paged regions; a key slot holding a
   region's key (bits [31:0]) holds its base VA (bits [95:32]), and after the traffic every
   used key without a slot conflict is in its slot; a valid page slot names a paged region, a
   page index within it, its own slot (page index XOR key index) and the page list's
   physical page. The key slot's fields above bit 95 are not checked: the chapter gives their
   order but not the widths of length, rights and the physical address. Both tests bound
   each read by 32 cycles from the command write to the status read that shows the result:
   the chapters say "within a few cycles" and give no figure, so the bound is the tests'
   reading. With ``+window=1`` (``rc_dbg_desc_win_*``, ``rc_dbg_key_win_*``) the same reads go
   through the observability block's debug window (*Observability*, Debug window: targets 2 to
   5, ``win_read`` of the firmware agent), each within that chapter's bound of 24 cycles: a
   status read issued more than 24 cycles after the command write's completion must not see
   the window busy (the answer came after that read was issued).
``omr_e2e_dbg_wheel`` (``+test=dbg_wheel``)
   Timer-wheel slot and entry reads through the debug window under traffic
   (``rc_dbg_wheel_*``; *Observability*, Debug window, targets 6 and 7, Reading the wheel).
   ``+wq`` connections (4) have their ACKs held by link gates, so their requesters keep
   packets outstanding and their retransmit timers armed (``TIMEOUT`` ``+timeout`` ticks,
   below ``TIMER_SLOTS``), beside ``+bg`` (8) connections of Writes (without immediate: B
   posts no receive WQE). Per round and held
   connection: its context line through the window (``TMR_QUEUED``, ``TMR_DEADLINE``); the
   slot ``TMR_DEADLINE mod TIMER_SLOTS`` (*Requester retransmission*, Retransmit timer: the
   slot of a deadline 1 to ``TIMER_SLOTS - 1`` ticks ahead) and its list walked entry by
   entry, each entry naming itself; the queue's retransmit entry must be in the list unless a
   second context read shows the deadline changed or the tick count reached it during the
   walk (then the round is retried); the slot of the current tick reads empty while the tick
   count stays. Each held connection must be found linked twice. Out-of-range indices
   (slot ``TIMER_SLOTS``, entry ``2 x NUM_QP``, descriptor cell ``DESC_CELLS``) answer
   ``DBG_STATUS[2]`` and ``[1]`` with zero data; targets 6 and 7 answer within 8 cycles.
   Then the gates are released and the scoreboard checks all traffic.

``omr_e2e_recreate_refill`` (``+test=recreate_refill``)
   A QP broken by a context write-back error, re-created while its old descriptor cell holds
   WQEs of the old SQ ring and a refill of that ring is in flight (*Integration guide*,
   Re-creating a broken QP; *Descriptor cache*, Requests, Refill engine, Pushes); the file's
   header gives the steps. Connection 0's A QP has its first two single-block Writes pushed
   (``PUSH_OK`` must move by two: the idle cell takes them) and ``DESC_SLOTS`` more in DRAM only,
   not told to the model, all rung together; the memory model delays every read of those
   later blocks by ``+refill_delay`` cycles (default ``(TIMER_SLOTS + 16) x TICK + 20,000``), so
   the refill the segmenter's requests start stays in flight. After the two Writes complete,
   the context write-back fails (QP broken event), firmware re-creates both QPs
   (``reset_conn``; the re-creation must end before the delayed refill can return), then nine
   Writes and Sends run on the new QPs, three of them after the refill has returned. Checks:
   the frame checker (no frame of A with another WQE's fields: every frame a packet of a
   message the model knows, at its PSN), the old WQEs' destination areas at B unchanged, every
   new message's CQE and data, the background connections' (``+bg``, 16 at enclosure-100g, 6
   at boot-25g so that no other queue shares the victim's cell), every QP READY at the end.
   ``+tick`` sets ``TICK`` and ``+qp_timeout`` every requester's ``TIMEOUT`` (the
   enclosure-100g line uses 20 and 1,000 so that the wait of ``TIMER_SLOTS + 16`` ticks is
   short). While the refill is held the
   descriptor client's in-order stream holds every other queue's refills too (*DMA engine*:
   per-client order), so the background connections pause for about ``+refill_delay`` cycles;
   the line raises ``+stall_cycles`` to 80,000. Lines ``rc_recreate_refill_boot`` (boot-25g,
   ``+tick=100``; passes, 101 s of wall-clock on a loaded machine) and
   ``rc_recreate_refill_enc`` (``+tick=20 +qp_timeout=1000``, 16 connections beside; not run
   yet, in the known-failing list until it is).
``omr_e2e_rq_flush`` (``+test=rq_flush``)
   The responder's RQ flush with several receive WQEs posted (*Responder*, RQ flush;
   *Completion unit*, Error controller; the file's header gives the steps): B posts
   ``+recvs`` receive WQEs (8); A sends ``+good`` (3) messages, Sends, Writes with immediate and
   Sends with immediate in turn, waits for them, then a Send longer than B's next receive WQE
   (local length error at B, NAK invalid to A) and ``+behind`` (3) Writes with immediate and
   Sends behind it. Beside the scoreboard: B's receive CQEs of the QP in RQ order, status 0
   for the good ones, ``OMR_ERR_LOC_LEN`` for the WQE the long Send was aimed at and
   ``OMR_ERR_FLUSH`` for every later one, each with its RQ index; A's CQEs 0, then
   ``OMR_ERR_REM_INV``, then ``OMR_ERR_FLUSH``; one QP error event on each side with that
   syndrome and QPN and no second one; on each side the completion unit's error events
   counted (responder source 1 on B, requester retransmission source 1 on A, one queue to
   ERROR on each); on the shared CQs every QP's CQEs in increasing WQE index; the QPs' STATE
   and ERR_SYN. Line ``rc_rq_flush_boot``; the enclosure-100g line is not in
   ``dv/e2e/tests.txt``: it has not been run.
``omr_e2e_irq`` (``+test=irq``), ``omr_e2e_irq_mon``
   Interrupts of A under traffic (*Completion unit*, Moderation and interrupts; *Register
   map*, ``IRQ_STATUS``, ``IRQ_MASK``, CQ doorbell arm). Sixteen CQs on A, CQ c on vector c
   mod 8, each one connection's SQ CQ, all polled; the event ring on vector 7; per vector
   (``VEC_CNT``, ``VEC_TMR``): (1, 0), (2, 0), (4, 0), (0, 0), (1000, 4), (1000, 12), (3, 6),
   (2, 0). ``omr_irq_handler`` takes every vector. Phases: every CQ armed and traffic on all
   connections; vectors 0 to 3 not re-armed while their connections carry traffic (the lazy
   disarm), then armed again; vectors 4 to 7 masked under traffic (each fires, its
   ``IRQ_STATUS`` bit read back set, its output low), then unmasked; a descriptor fetch error
   whose QP error event fires vector 7. Between the second and third phases, on each of vectors
   0 to 3 (count mode), with the vector's other CQs idle: ``VEC_CNT`` (at least one) messages,
   one at a time, on an armed CQ that the handler does not re-arm (exactly one fire expected)
   and one more message on it (no fire expected: its CQ is disarmed). ``omr_e2e_irq_mon`` records, from the end of A's
   first core reset (before it the level outputs are not driven from reset), every CQE and event entry
   write completion (write response), every vector fire (``vec_fire`` of the completion unit,
   sampled by ``omr_tb_top`` by hierarchical reference into ``omr_e2e_irq_probe``), the levels,
   the handler's arms and clears and the mask writes, and judges the record at the end (its
   header gives the rules K1 to K5): no fire without enough completed CQEs of CQs that may be
   armed since the vector's previous fire (VEC_CNT of them in count mode); a fire within 64
   cycles once the count is reached by CQEs of surely armed CQs, and within VEC_TMR + 1 ticks
   plus 64 cycles of the first such CQE; a timer fire no sooner than VEC_TMR - 1 ticks after
   its first CQE; a fire of the event ring's vector within 64 cycles of each event entry
   write; the level outputs against fires, clears and the mask (8 cycles). Events closer than
   32 cycles (an arm and a CQE, a CQE and a fire) are taken both ways, so those checks are
   one-sided; on a vector that fires on every counted CQE, a CQE is surely counted when it is
   the only CQE completion of the vector's CQs near the one fire that follows it within 32
   cycles (that fire needs a counted CQE, and only this one can be it). Beside it: every vector fired in the first phase; CQEs of surely disarmed CQs
   came on vectors 0 to 3. B's interrupts are not checked (its vectors stay masked). Line
   ``rc_irq_boot`` (passes, 58 s of wall-clock, 4,339 checks) and ``rc_irq_enc`` (not run yet,
   in the known-failing list until it is).
``omr_e2e_err_source`` (``+test=err_source``, ``+source=NAME``)
   One error source at a time with every check the *Completion unit* chapter's promise asks
   for (Error sources; the file's header gives the sources and steps): on connection 0, two
   good Writes, then the faulty message and ``+behind`` (2) Writes behind it, rung together,
   beside ``+bg`` connections on the same CQs. Sources: ``lkey_bounds``, ``lkey_pd``,
   ``lkey_tag``, ``lkey_rights`` (A's SGE lkey, ``OMR_ERR_LOC_PROT``), ``rkey_bounds``,
   ``rkey_pd``, ``rkey_tag``, ``rkey_rights`` (B refuses the rkey, ``OMR_ERR_REM_ACC`` on
   both), ``recv_lkey`` (B's receive SGE lkey, NAK operational: ``OMR_ERR_REM_OP`` at A,
   ``OMR_ERR_LOC_PROT`` at B), ``rnr_exhaust`` (``OMR_ERR_RNR_RETRY``, RNR_LIM 2),
   ``gather_decerr`` (``OMR_ERR_AXI_GATHER``), ``ctx_fill_decerr`` (QP broken,
   ``OMR_ERR_CTX_FILL``). Beside the scoreboard: A's CQEs of the QP (two good, the syndrome,
   ``OMR_ERR_FLUSH`` behind it; none after the good ones for a broken QP); one event on A and,
   where B's QP fails, one on B, with type, syndrome and QPN; the completion unit's error
   events on both instances (the error controller's reports per source: exactly one of the
   source's unit, the TX frame builder's second report of a key-marked frame and the
   segmenter's report of a broken queue's failed read allowed, as the chapters leave them
   open; queues moved to ERROR; queues reported broken); STATE and ERR_SYN of every QP but a
   broken one; WQE order per QP on the shared CQs. Lines ``rc_esrc_<source>_boot`` for the
   ten sources (the three lkey lines and ``recv_lkey`` known to fail, see the known-failing
   list); no enclosure-100g line: not run.

Protocol checkers (``dv/checkers``)
-----------------------------------

Bound by module name to both wrappers, with the wrapper's port names; parameters per wrapper.

``omr_axi4_chk``
   AW, W, AR held with payload until ready; INCR only; full-width size; at most 1 KB per burst;
   no 4 KB crossing; wlast on the last beat of each AW's burst in AW order (data may lead its
   AW); at most ``AXI_RD_OUT`` reads and ``AXI_WR_OUT`` writes outstanding; distinct IDs among
   outstanding reads and among outstanding writes (Integration guide, Port timing); valid and
   ready never unknown. On the memory model's side: R and B held, and only for an outstanding
   ID.
``omr_axil_chk``
   AW, W, AR, B, R held until the handshake; a B only for a write whose address and data were
   both accepted and not answered, an R only for an accepted, unanswered read; no unknown
   ready, valid or response.
``omr_axis_chk``
   TX: beat held until ``tready``; once a frame's first beat is taken, ``tvalid`` high on every
   cycle ``tready`` is high until its last beat; ``tkeep`` all ones before the last beat and
   contiguous from bit 0, not empty, on it. RX (the MAC model): the same ``tkeep`` rules.

Python checks (``dv/py``)
-------------------------

``test_tx_pcap.py``
   Reads every dump (``<prefix>_A.pcap``, ``<prefix>_B.pcap``, each with a ``.cfg`` written by
   the simulation: the node's addresses and each QP's fields) and checks with scapy every
   non-aborted frame's Ethernet, 802.1Q, IPv4 and UDP fields and both checksums, the
   transport header's defined fields, the payload size the opcode allows, and with zlib the CRC
   trailer. Under pytest it checks the dumps of the simulations named in ``$OMR_PCAP_TESTS``
   (comma-separated ``<build>/<test>``, the folders under ``build/test`` the runner gives those
   tests); an unset variable, a missing dump or a run without frames fails. As a script it
   checks the files named: every top-level test runs it on its own dumps at the end (a test
   that cannot run it fails).
``gen_malformed_rx.py``
   Writes ``dv/tests/cases/malformed_rx_enclosure_100g.txt`` and ``..._boot_25g.txt``
   (generated files, with that note in their header): a valid single-packet Write spoiled in
   one way per frame, each with the reason the *RX parser* chapter (Drop reasons) gives it: bad
   IPv4 checksum (BAD_IPCSUM), bad UDP checksum (BAD_UDPCSUM), bad CRC (BAD_CRC), IHL 6 and a
   fragment with MF (IP_UNSUP), wrong destination MAC and wrong destination IP (WRONG_DST),
   unknown QPN 11, not accepted (QPN), truncated by 20 bytes (MALFORMED: datagram longer than
   the frame), payload of MTU + 64 bytes (TOO_LONG), MAC error on ``tuser`` (MAC_ERR), then the
   valid frame.
``test_rx_cases.py``
   The committed case files equal the generator's output, and each frame is spoiled as its
   reason says and in no other way (checksums and CRC rechecked with scapy and zlib).

Interpretations
---------------

Where the specification is silent, the environment assumes the following.

* Pacing: the MAC model paces at the configuration's port rate, 100 Gb/s at enclosure-100g and
  25 Gb/s at boot-25g (at 100 Gb/s a 128-bit port at 312.5 MHz, 40 Gb/s, is never paced), with
  20 bytes of preamble and inter-frame gap per frame and no FCS.
* A write answered with SLVERR or DECERR leaves the memory model's bytes unchanged.
* The context line firmware writes: the requester's ``UNA_PSN`` equals ``NPSN`` (nothing
  unacknowledged), ``TOKENS`` starts at the bucket depth, ``STATE`` is READY; other fields of
  the non-static groups are zero.
* A Write without immediate completes nothing at the responder: B's CQ stays empty.
* The ACK of a single message arrives before or shortly after the requester's CQE (the test
  waits 200 core_clk cycles after the CQE before comparing frames).
* Doorbell time is the cycle its AXI4-Lite address and data have both been taken; a TX beat's
  time is the core_clk count at the mac_clk edge that takes it.

Not built yet
-------------

A rate-limited test. The enclosure-100g lines of ``omr_e2e_recreate_refill``,
``omr_e2e_rq_flush``, ``omr_e2e_irq`` and ``omr_e2e_err_source``: not run, so not in the list.
Interrupts of instance B are not checked by any test. The link model's random drop
(``drop_pm``) acts on both directions alike; a test that loses frames in one direction only
uses targeted or periodic drops (``rc_sr_goodput_enc``, ``rc_sr_send_all_*``).
