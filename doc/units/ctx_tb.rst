Context cache unit testbench
============================

The unit testbench of the context cache ``omr_ctx`` (top ``omr_ctx_tb``, files in
``dv/unit/ctx``, file list ``dv/unit/ctx/ctx_tb.f``, test lines in ``dv/unit/ctx/tests.txt``).
Its stimulus, reference model and checks are written from the specification: the chapter *Unit
interfaces* (sections Conventions, Configuration parameters, Context cache, DMA client ports),
*Omaha-RNIC architecture* section 6 (Context cache) and the corner cases of *Omaha-RNIC
requirements* (Acceptance). From the unit's microarchitecture chapter it takes only the event
bit order and stated latencies; no expected value comes from the design.

.. contents::
   :local:

Running
-------

Each line of ``dv/unit/ctx/tests.txt`` is one test in the runner format
(``<name> <top> <file list> [+plusarg ...] [-Ddefine ...]``); ``dv/run_tests.py --list
dv/unit/ctx/tests.txt`` builds and runs them, ``make test`` once the lines are in the project's
test list. A configuration is chosen at compile time with ``-DCFG_ENCLOSURE`` (QID_W 15,
512 entries, 4 ways, CTX_ROB 256, DATA_W 512) or ``-DCFG_BOOT`` (QID_W 7, 16 entries, 2 ways,
CTX_ROB 16, DATA_W 128); compiling with neither stops at an undefined macro. Plusargs:
``+test=NAME``, ``+seed=N`` (every random choice), ``+n=N`` (random requests per client,
default 1500), ``+max_cycles=N``, ``+trace_dma=1`` (print every DMA request, last read beat and
write completion) and the test's own plusargs below.

A test passes when it exits 0, prints ``TEST PASSED: <n> responses checked, <m> with data`` and
prints no ``TEST FAILED``, ``%Error`` or assertion failure. ``TEST PASSED`` is printed only when
no check failed and at least one response, and one response's data, were checked. Every
failed check prints ``TEST FAILED: cycle <c>: <reason>`` (the first 40; the rest are counted),
and the test then ends with ``TEST FAILED: <n> check failures`` and ``$fatal``. After 400
failures the test stops early.

Structure
---------

Layered and class-based, on small classes of its own (no UVM, no factory, phases or
configuration database), one class per file, collected by the package ``omr_ctx_tb_pkg``.

``omr_ctx_tb``
   Top: clock, the DUT with the configuration's parameters, the interfaces, the test chosen by
   ``+test``.
``omr_ctx_tb_cfg_pkg``
   Sizes of the configuration chosen by the define; the client order seg, resp, retx, cq, csr,
   dbg.
``omr_ctx_client_if``, ``omr_ctx_dma_if``, ``omr_ctx_misc_if``
   Interfaces. The client and DMA interfaces carry concurrent assertions on the bench's own
   side of each handshake (held request, reserved response space, held read data).
``omr_ctx_port_chk`` (bound into ``omr_ctx``) and ``omr_ctx_client_chk``
   Concurrent assertions on every DUT port, listed under Checks.
``ctx_env``
   The components and the cycle loop: at each falling clock edge every component drives its
   outputs for the next rising edge; four time units later (inputs and the DUT's combinational
   outputs settled) every component samples the transfers of that edge. Reset, the cycle
   watchdog and the accepted-requests-per-cycle measurement live here.
``ctx_client_agent`` (six) and ``ctx_traffic``
   One client port each: directed requests queued by a test, then random ones from a traffic
   profile (operation weights, a qid pool with a hot subset, write-mask styles: random density,
   all bytes, one context field group, one byte, none, a byte range; idle share). A client
   presents a request only while its accepted requests plus the presented one fit its credit
   (4 to 16, the response space it reserved), holds it until ready, and takes each response by
   tag. Fields an operation ignores (wdata and wmask of READ, FLUSH, INVAL and DBG_WAY, wmask of
   INSTALL) carry random values.
``ctx_dram_model``
   DRAM and the DMA engine's context client ports, with the DMA checks.
``ctx_scoreboard`` and ``ctx_line_model``
   Reference model and response checks.
``ctx_rng``
   SplitMix64 generator; every component has its own stream derived from ``+seed``.
   ``randomize()`` is not used (slow on Verilator), and neither is ``$urandom``, so that one
   component's draws do not move another's.
``ctx_cover``, ``ctx_lat_stat``
   Cover counters, latency statistics.
``ctx_op``, ``ctx_fill_rec``, ``ctx_err_exp``, ``ctx_rd_req``, ``ctx_wr_req``
   Transaction records.
``ctx_test`` and ``ctx_test_<name>``
   The tests, one per file.

DRAM model
----------

Sparse memory of one 128-byte line per qid with random initial contents. As the interface
requires of the DMA engine, read data returns in request order, ``ceil(128/KEEP_W)`` beats
packed from lane 0, and write completions return in request order; what varies is the read
latency of each request (acceptance to first beat, uniform in a test's range, 0 to 300 by
default), gaps between beats, random backpressure on ``m_dma_rd_ready``, ``m_dma_wr_ready``
and ``m_dma_wrd_ready``, and the write completion latency (per qid where a test sets it).
Reordering beyond that is not modelled: the interface returns data in request order per port.
A read snapshots DRAM when accepted; a write changes DRAM when its last data beat arrives.
``m_dma_wrd_ready`` is high only for a write request already accepted.

Errors: SLVERR/DECERR on reads and on write completions, by qid, on a schedule (every Nth
request) or at random per mille. An errored read sets ``s_dma_rd_err`` from the first beat of the
failing burst to the last beat and sends garbage in those beats; a line has two bursts only when
it crosses a 1 KB boundary (``+base_unaligned=1``), and then either burst may fail. A write
answered with an error leaves DRAM unchanged.

Reference model
---------------

Per qid the model keeps, for each byte of the line, two sets of values: ``c``, the values the
byte may have now, and ``h``, the values DRAM may hold or come to hold for it (its value when
DRAM was last known, and every value the line has had since, any of which a write-back may
carry). Requests of one qid take effect in the order the DUT accepted them across all clients;
the model applies each when its response arrives, which must be in that order.

- WRITE: ``c`` of each masked byte becomes the written value (added to ``h``); the response must
  be the merged line. READ: the response must be the line. Each response then resolves ``c``
  to the values returned.
- INSTALL writes all 128 bytes, whatever ``wmask``.
- FLUSH: once answered, DRAM is known: ``c = h =`` DRAM's line, after checking it (below).
- INVAL: the line becomes DRAM's, ``c = h``: any value since DRAM was last known.
- A write-back answered with an error may lose the cached value: ``c = h`` at once, and again
  after each request of that qid outstanding at the time.
- Reset: DRAM is known, ``c = h =`` DRAM's line for every qid.
- An errored READ or WRITE changes nothing (the line stays invalid; the WRITE is not merged).

The sets hold one value except after INVAL, a write-back error or where the model cannot know
which version DRAM holds, so nearly every data check compares one exact expected line.

Checks
------

Every response (scoreboard and agents):

- Its tag is that of a request outstanding on that client (else a phantom response).
- Order: it answers the oldest outstanding request of its qid (DBG_WAY excepted: its qid field
  is a set and way, and it is ordered against nothing).
- READ and WRITE data as above, byte by byte.
- ``rsp_err``: only where a failed fill of that qid could have served the request (the fill's
  read accepted before the response, the request accepted no later than 64 cycles after the
  fill's last beat, no INSTALL of the qid accepted in between); never on INSTALL, INVAL or
  DBG_WAY; on FLUSH only if a write-back of that qid failed while the FLUSH was outstanding.
- After an errored response, the next error-free READ or WRITE of that qid must have been
  served by a new fill issued after the failed one (the line stayed invalid), unless an INSTALL
  came between. Errored beats carry garbage, so a line made valid from them fails the data
  check.
- Every failed fill answers at least one request with ``rsp_err``.
- FLUSH: its response comes after the write response of every write-back of its qid, and DRAM
  then holds the line.

DMA traffic (DRAM model), on every request:

- The address is ``cfg_ctx_base + qid*128`` for a qid below NUM_QP+NUM_RAW, and the length 128.
- No second read of a qid while its fill is in flight (from read acceptance to last beat): a
  second miss merges and issues no read.
- No read of a qid while a write-back of that qid has no write completion, and no write-back of a
  qid while its fill is in flight: the stale-DRAM race.
- At most one fill in flight per set, with set = qid mod (CTX_ENTRIES/CTX_WAYS), the low bits of
  the qid as the interface's ``{set, way}`` DBG_WAY encoding implies.
- Write data: ``ceil(128/KEEP_W)`` beats per write, ``m_dma_wrd_last`` on the last one only.
- After a reset, no read or write before the first client request.

Error reports: every failed fill owes one ``m_err_*`` report with code ``OMR_ERR_CTX_FILL`` and
its qid, every failed write-back one with ``OMR_ERR_CTX_WB``, no earlier than the DUT received
the error and within 2000 cycles; any other report fails.

Concurrent assertions (``--assert``), bound checker ``omr_ctx_port_chk`` on the DUT's ports:

- Every client request: valid held and payload stable until ready; opcode 0 to 5; ready never
  unknown outside reset.
- Every client response: never more responses than accepted requests of that client (so never
  beyond its credit); valid, tag and error flag never unknown.
- DMA read request, write request, write data: valid held and payload stable until ready;
  length 128; a data beat only for an accepted write request; last flag on beat
  ``ceil(128/KEEP_W)`` only; valids and ``s_dma_rd_ready`` never unknown.
- ``m_err_code`` only ``OMR_ERR_CTX_FILL`` or ``OMR_ERR_CTX_WB`` (low four bits).

Event counts (``ev_pulse``), at the end of a test without reset under traffic: one write-back
event per DMA write, one fill-error event per failed fill, one write-back-error event per failed
write-back, one debug-read event per DBG_WAY request. Other events (hit, miss, merge, evict,
set-conflict wait) depend on the design's internal retries and are printed, not checked. The
checks run only once the unit's microarchitecture chapter gives the bit order
(``ev_order_defined()`` in ``omr_ctx_tb_cfg_pkg``); until then the test prints a note that the
counts were not checked.

And in the interfaces, on the bench's side: a client's request held until ready and presented
only within its credit; read data held until the DUT takes it.

Watchdog: ``TEST FAILED: watchdog`` and ``$fatal`` when the cycle limit (``+max_cycles``,
default 3,000,000) is reached, or when requests or DMA transfers are outstanding and no
transfer of any kind happened for 20,000 cycles.

End of test: the test's traffic drains, then every qid the model holds is flushed (each FLUSH
response checks DRAM against the model) and read back (a fill checked against the model). No
request may be left without a response and no error report may be left owed.

Interpretations
---------------

Where the specification leaves a point open, the bench takes the reading below. A failure on
one of these points is reported as such.

- Request order is acceptance order (the transfer at the port). Two requests for the same qid
  accepted in the same cycle have no defined order and fail the test (the interface takes one
  lookup per cycle).
- The response data of INSTALL, FLUSH and INVAL is not checked: the interface defines data only
  for READ, WRITE and DBG_WAY.
- INSTALL, FLUSH and INVAL do not wait on a fill, so they never carry ``rsp_err`` (``rsp_err``
  means the fill returned an error); a FLUSH whose write-back failed may or may not.
- After a failed write-back the specification does not say whether the cache keeps the dirty
  line; the model allows both (the byte sets above).
- A FLUSH response means DRAM holds the line: its response follows the write response of any
  write-back of that qid, including one of an earlier eviction.
- The set of a qid is its low bits, qid mod (CTX_ENTRIES/CTX_WAYS).
- A fill error report may come from the first errored beat on.
- ``m_err_code`` is 4 bits wide in the interface while the ``OMR_ERR_*`` codes are 8 bits; the
  bench compares the low four bits (0xC and 0xD).

Tests
-----

Every test ends with the drain above and the generic checks. Each directed test also requires
its cover point (below) to be reached: a test whose scenario did not happen fails.

``random`` (lines ``ctx_random_many``, ``_few``, ``_err``, ``_unaligned``)
   All operations on all six clients, random credits (4 to 16) and idle shares, memory
   latency 0 to 300, backpressure (``+bp``, 75%). ``_many``: 4 x CTX_ENTRIES qids (evictions,
   set conflicts); ``_few``: 8 qids, heavy reuse; ``_err``: read and write-back errors at 25 per
   mille; ``_unaligned``: a base that is not 128-byte aligned, so that lines cross 1 KB
   boundaries and fail in their second burst.
``merge``
   Cold qid per round, one to four READ/WRITE from every client during its 250-cycle fill:
   exactly one DMA read per round. Requires ``merge_candidate``.
``wb_race``
   The requirements' write-back racing a new miss on the same qid: WAYS+1 dirty qids of one
   set, slow write completions (300 to 600 cycles), fast reads, the evicted qid requested again
   0 to 40 cycles after its write-back is accepted; a FLUSH followed at once by a READ from
   another client. Requires ``race_request_while_writeback_pending``.
``set_conflict``
   3 x WAYS qids in each of two sets on four clients (evictions, conflicting misses); two
   clients hit background qids of other sets, which must never be filled again; their latency
   is printed. Requires ``set_conflict_candidate`` and ``dma_write``.
``one_qid``
   All six clients, all operations, one qid. Requires ``all_clients_outstanding_on_one_qid``.
``storm``
   All clients at full credit, no idle, hits and misses, DMA always ready. Requires
   ``all_clients_at_full_credit``. The credit is 16, or CTX_ROB/6 where that is less (2 at
   boot-25g), so that six full credits fit in the responses the cache can hold.
``reset``
   Reset of 1 to 20 cycles five times under traffic; then 300 quiet cycles with no response and
   no DMA request, a DBG_WAY sweep that must find no valid way, and a READ of every qid touched,
   which must return DRAM's contents. Requires ``reset_with_traffic_outstanding``.
``all_hit``
   Lines ``ctx_all_hit`` with 40% WRITE, ``ctx_all_hit_rd`` with READ only (``+wr_pct``).
   Measures lookups per cycle at all hits (below); no fill allowed.
``miss_lat``
   Measures miss-to-response latency (below); a miss answered sooner than the memory latency
   fails.
``miss_tput``
   READ and WRITE over 2 x CTX_ENTRIES qids (1,024 at enclosure-100g), six clients at credit 16,
   no idle, memory latency fixed at 200 cycles: accepted requests per cycle when about half the
   requests miss (below). No unit-level target; the generic checks decide the test.
``nonblock``
   A hit to another set issued after a miss is answered before the miss; a miss to another set
   issued after a conflicting miss that waits for its set's fill is answered before it. Each
   request is presented only after the one before it was accepted, so the order is fixed.
   Five cold qids a round: 20 rounds, 6 at boot-25g (68 qids).
``dbg``
   DBG_WAY sweeps of a quiet cache: after reset nothing valid; after READs each qid in exactly
   one way of its set, clean, with the model's data; after WRITEs dirty; after FLUSH and INVAL
   absent; after INSTALL present and dirty. Then random traffic with DBG_WAY.
``fill_err``
   A quarter of the qids poisoned for reads, every 17th other read failing, long latency so
   requests merge on failing fills; then the poison is lifted. Requires ``rsp_err_fill``,
   ``rsp_err_merged``, ``refill_after_fill_error``, ``err_report_fill``.
``wb_err``
   Write-heavy traffic with evictions and FLUSH, a quarter of the qids and every 13th other
   write-back failing. Requires ``writeback_error``, ``err_report_wb``.
``wb_policy``
   Quiet directed checks of what is written back: FLUSH of a clean line writes nothing; FLUSH
   of a dirty line writes once; WRITE then INVAL writes nothing and a READ returns DRAM's older
   value; evicting clean lines writes nothing.
``q1024``
   READ and WRITE (60/40) over 1,024 random qids at enclosure-100g (the requirements' 1,024
   QPs against 512 entries; 2 x ``CTX_ENTRIES`` = 32 at boot-25g), six clients at credit 16
   without idle cycles, 200-cycle memory, DMA always ready. After a warm-up pass it prints the
   lookups per cycle and the fraction of cycles in which some client presents a request the
   cache refuses. No unit-level figure is specified for this load, so only the generic checks
   decide the test.
``hit_pattern``
   All-hit sequences with 40% WRITE, ``+pattern=``: ``same_line`` (one qid for all clients),
   ``two_lines`` (two qids of one set), ``same_way`` (one qid per set, each installed into an
   empty set), ``same_set`` (every way of one set). Six clients at credit 16 without idle
   cycles. Fails below one lookup per cycle (the target holds on every hit sequence) or on any
   fill.
``conflict_hit``
   Parked misses must not slow hits on other sets. seg, resp and retx READ installed qids of
   the even sets, each presenting on 20% of cycles; cq, csr and dbg READ many cold qids of a
   quarter of the sets (the odd ones), at a credit of ``CTX_ROB`` / 8 each (16 at
   enclosure-100g, 2 at boot-25g), 200-cycle memory. The hit clients' accepted lookups per
   cycle with the misses running must not fall more than 0.02 below the rate measured with the
   hit clients alone (windows of at least 4,000 cycles each); a phase without fills fails.

Measurements
------------

Printed as ``MEASURE <name> ...`` lines:

- ``lookups_per_cycle value=<v> accepted=<a> cycles=<c> target=1.0`` (test ``all_hit``): accepted
  requests per cycle while all six clients present READ/WRITE hits at credit 16, from 100
  cycles after the start until the first client runs out of requests. The test fails below
  the target of one lookup per cycle.
- ``miss_latency_serial_cycles`` and ``miss_latency_loaded_cycles samples=.. min=.. mean=..
  max=.. mem_read_latency=200`` (test ``miss_lat``): request acceptance to response, one miss
  at a time and with six clients at credit 16.
- ``lookups_per_cycle_misses value=<v> ... fills=<f> qids=<q> mem_latency=200
  client_credit_total=96`` (test ``miss_tput``): accepted requests per cycle after a warm-up.
  The clients hold at most 96 requests, so the figure is bounded by 96 over the mean response
  latency: it shows the cache under the clients' credit, not its own limit.
- ``ctx_q1024_lookups_per_cycle`` and ``ctx_q1024_refused_fraction`` (test ``q1024``),
  measured by ``make test TESTS='ctx_q1024_*'`` on the current RTL (the lookup stage split into
  ``omr_ctx_lookup``, ``omr_ctx_tag`` and ``omr_ctx_way``; the figures before and after that
  split are identical): ``ctx_q1024_enc`` 0.2757 lookups per cycle (17,001 accepted in 61,670
  cycles, 1,024 qids over 512 entries), some client refused on 0.0001 of the cycles (4); the
  rate is the clients' 96 credits over the mean response latency. ``ctx_q1024_boot`` 0.0442
  (8,943 in 202,369 cycles, 32 qids over 16 entries, two ways), refused on every cycle
  (1.0000): the 96 credits exceed the 16-entry ROB.
- ``ctx_hit_pattern_lookups_per_cycle value=<v> ... pattern=<p> target=1.0`` (test
  ``hit_pattern``). Runs of ``make test TESTS='ctx_hit_*'`` on the current RTL: 1.00 on every
  pattern (same line, two lines of one set, same way, same set) at both configurations.
- ``ctx_conflict_hit_rate_alone`` and ``ctx_conflict_hit_rate_with_misses`` (test
  ``conflict_hit``), each with the fraction of the hit clients' presented cycles that were
  refused (arbitration among the hit clients included), measured by ``make test
  TESTS='ctx_conflict_hit_*'`` on the same RTL: ``ctx_conflict_hit_enc`` 0.5589 alone
  (refused 0.2255), 0.5471 with 32 sets of parked misses (refused 0.3267; 592 fills);
  ``ctx_conflict_hit_boot`` 0.5704 (refused 0.2313) and 0.5655 with 2 sets (refused 0.2305;
  52 fills). Both pass (within 0.02 of alone).
- ``hit_latency_cycles`` and ``miss_latency_cycles`` in every test (a request counts as a miss
  when a fill of its qid was issued while it was outstanding).

Cover points
------------

Counters printed as ``COVER <name>=<count>``: one per operation, ``merge_candidate`` (request
accepted while its qid's fill was in flight), ``set_conflict_candidate`` (while another qid of
its set was filling), ``race_request_while_writeback_pending``, ``fill_right_after_writeback``
(a fill of a qid within 32 cycles of its write completion), ``rsp_err_fill``,
``rsp_err_merged``, ``refill_after_fill_error``, ``writeback_error``,
``flush_with_writeback_error``, ``err_report_fill``, ``err_report_wb``, ``dma_read``,
``dma_write``, ``dma_read_error``, ``dma_write_error``, ``all_clients_outstanding_on_one_qid``,
``all_clients_at_full_credit``, ``reset_with_traffic_outstanding``,
``cycles_with_several_acceptances``, ``dbg_way_valid``, ``dbg_way_invalid``. They are counters,
not covergroups: Verilator's ``get_coverage()`` returns 0, so a covergroup could not be checked
by the test itself.

What the bench does not do
--------------------------

- The DBG_WAY info field (valid, dirty, owner qid) is decoded only once the unit's
  microarchitecture chapter gives its bit layout (``dbg_info_defined()``): the interface names
  the fields but not their bits, and at enclosure-100g a 15-bit qid, valid and dirty do not fit
  in 16 bits. Until then the ``dbg`` test fails with ``DBG_WAY info layout not given by the
  specification`` and the reset test's sweep checks nothing.
- It does not check that DBG_WAY leaves replacement state untouched.
- It does not check the dirty flag of DBG_WAY under traffic (only in the quiet ``dbg`` test).
- The random tests cannot tell a wrong write-back on INVAL from a correct drop (both values are
  in ``h``); ``wb_policy`` checks it on a quiet cache.
- Reordering of DMA data across requests is not modelled (the interface forbids it).
- Response data of INSTALL, FLUSH and INVAL is not checked (see Interpretations).
