Synthesis and timing
====================

This chapter gives the settings of the OpenROAD flow on ASAP7, the results of synthesis and of
static timing at the slow corner with the make target that produced each figure, the worst paths
and what the RTL should do about them, and what has not been run. The targets are those of the
requirements: core_clk at 400 MHz (2,500 ps) and mac_clk at 312.5 MHz (3,200 ps) at the ASAP7
slow corner, with delays on every port. The clocks are never relaxed to meet them.

.. contents::
   :local:

Targets
-------

=================  =========================================================================
target             what runs it
=================  =========================================================================
``make synth``     enclosure-100g, the main configuration: synthesis, then setup timing at
                   the slow corner WC and hold at the fast corner BC of the synthesized netlist
``make synth-boot``  boot-25g, the same
``make synth-unit``  one unit alone, ``UNIT=omr_<unit>``, with the parameters ``omr_top`` gives
                   it in ``SYN_CONFIG=enclosure`` (default) or ``boot``
=================  =========================================================================

The targets are in ``syn/flow.mk`` and call ``syn/synth.sh``. They need ``FLOW_HOME`` (the
OpenROAD flow scripts) and run outside the per-landing CI. Each step prints a PASS or FAIL
line: ``synth:<name>`` (the flow's synthesis), ``synth:<name>:timing`` (the reports were
written) and ``synth:<name>:setup-WC`` (the goal: no negative setup slack in either clock group
at the slow corner). A run that cannot reach a step, or a report that lacks its section, is a
FAIL, and the script exits non-zero.

``syn/synth.sh`` copies ``rtl/`` and ``syn/`` to ``build/syn/tree-<name>`` with the revision and
the list of uncommitted files (``SOURCE``), goes on with that copy of itself, and runs the flow
in ``build/syn/<name>`` with ``nice -n 15`` and at most 4 parallel jobs. Reports land in
``build/syn/<name>/timing``:

=============================  ==========================================================
file                           content
=============================  ==========================================================
``area.txt``                   instances and LEF area by unit and kind, macros by master
``setup_synth.txt``            worst slack per clock group at WC, failing endpoint count,
                               failing endpoints by unit, path classes (start and end
                               register with bit indices folded), worst first
``setup_synth.paths.txt``      the ten worst setup paths in full
``setup_synth.endpoints.txt``  every listed failing endpoint: slack, clock, units, registers
``hold_synth*``                the same for hold at BC
``erc_synth.txt``              slew, capacitance and fanout limit violations
=============================  ==========================================================

The flow names its standard cells by number after mapping; a flop is reported under the RTL
name of the net its output drives, macros and ports under their own names. The unit of a
register is the first ``u_*`` level under ``u_top``. Combinational cells cannot be given to a
unit in a flattened netlist, so the area table counts them in one line.

Flow settings
-------------

``syn/config_enclosure.mk`` holds every setting; ``syn/config_boot.mk`` names boot-25g's wrapper,
its macros and its sizes and includes it.

==============================  ===============================================================
setting                         value and reason
==============================  ===============================================================
``VERILOG_FILES``               the files of ``rtl/omr.f``, expanded in make (``-f`` lines
                                followed, comments dropped), and the configuration wrapper
``VERILOG_INCLUDE_DIRS``        ``rtl/include``
``VERILOG_DEFINES``             ``-D OMR_ASAP7``: the RAM wrappers tile the platform's macros,
                                ``omr_clk_gate`` instantiates ``ICGx1_ASAP7_75t_R``
``SYNTH_HDL_FRONTEND``          ``slang`` (the flow adds ``-D SYNTHESIS``, ``--ignore-assertions``
                                and black-boxes every cell of ``ADDITIONAL_LIBS``)
``SYNTH_ARGS``                  ``-noabc``: Yosys's own ABC pass is skipped; the flow's mapping
                                ABC pass (speed script) maps to the library
``ABC_CLOCK_PERIOD_IN_PS``      2500: the SDC sets its periods through Tcl variables, which the
                                flow's scan of the SDC for a period cannot read
``CORNER``, ``CORNERS``         ``WC`` for synthesis; ``WC BC`` for timing, with
                                ``WC_LIB_FILES`` and ``BC_LIB_FILES`` the platform's SS and FF
                                libraries plus the macros' Liberty files
``ADDER_MAP_FILE``              empty: the platform's full-adder map is not used; the flow's
                                Kogge-Stone carry map stays
``MACRO_PLACE_HALO``            ``2 2``
``ADDITIONAL_LEFS``, ``_LIBS``  the macro shapes the RAM wrappers pick at the configuration
                                (below)
``SYNTH_MEMORY_MAX_BITS``       73,984 (enclosure-100g), 18,688 (boot-25g): see *Flop arrays
                                over 4,096 bits*
``SDC_FILE``                    ``syn/omr.sdc``
==============================  ===============================================================

The platform gives one Liberty view per macro (0.7 V, 25 C, time in ns); the flow uses it at
both corners, so macro timing is not derated for the slow corner.

Memory macros
-------------

With ``OMR_ASAP7`` the RAM wrappers tile arrays over 4,096 bits from the platform's macros
(*Common cells*, *RAM wrappers*). The instance pins of ``rtl/common/omr_ram_asap7.v``
(``clk, ce_in, we_in, addr_in, wd_in, rd_out``) and ``rtl/common/omr_rf_asap7.v`` (``wclk, rclk,
wen_in, waddr_in, wdata_in, wmask_in, ren_in, raddr_in, rdata_out``) were compared with the
platform's Liberty and LEF files of every shape the wrappers list: names and bus widths agree
(address width ``clog2`` of the words). The synthesized netlists link in OpenROAD against the
LEF and Liberty views with no missing or unconnected macro pin reported.

Macros per configuration, counted in the synthesized netlist (``area.txt``):

========================  ==============  ==============
macro                     enclosure-100g  boot-25g
========================  ==============  ==============
fakeram7_128x64           120 (1)         8
fakeram7_256x256          36 (1)          --
fakeram7_64x256           --              22
fakeram_256x128           1 (1)           2
fakeram_256x64            2 (1)           --
fakeram_512x8             164 (1)         --
fakeregfile_128x64        1095 (1)        --
fakeregfile_32x46         23 (1)          --
fakeregfile_64x64         4 (1)           20
========================  ==============  ==============

(1) Counted by Yosys on the elaborated design (read_slang with ``OMR_ASAP7``, flattened, macros
as black boxes), not yet in a synthesized netlist; see *Results*.

boot-25g by unit: ``u_ctx`` 18 fakeram7_64x256, ``u_desc`` 4 fakeram7_64x256, ``u_dma`` 4
fakeram7_128x64, ``u_txb`` 4 fakeram7_128x64, ``u_rxp`` 2 fakeram_256x128, ``u_resp`` 16
fakeregfile_64x64, ``u_retx`` 4 fakeregfile_64x64.

``omr_clk_gate`` is instantiated by no unit, so its ICG path was not exercised by synthesis.

Flop arrays over 4,096 bits
---------------------------

The flow refuses an array over ``SYNTH_MEMORY_MAX_BITS`` (4,096 by default) that stays in
flops. Every RAM over 4,096 bits is behind the RAM wrappers, but ``omr_async_fifo`` keeps its
entries in flops, as no two-clock RAM wrapper exists:

=========================  ==============================  ==============================
instance                   enclosure-100g                  boot-25g
=========================  ==============================  ==============================
``u_txb.u_txf`` (TX FIFO)  128 x 578 = 73,984 bits         128 x 146 = 18,688 bits
``u_rxp.u_rxf`` (RX FIFO)  16 x 579 = 9,264 bits           16 x 147 = 2,352 bits
=========================  ==============================  ==============================

``SYNTH_MEMORY_MAX_BITS`` is set to the TX FIFO's size in each configuration so that synthesis
runs with the RTL as it is; this is a waiver of the flow's memory check for these two arrays,
and an open RTL item (*Recommendations*). Any other array over 4,096 bits in flops still stops
synthesis.

Results
-------

Sources: revision 397fa82 of the repository with the uncommitted RTL of the working tree at
that time (the context cache's ``rtl/ctx`` among it), as recorded in ``SOURCE``.

boot-25g
~~~~~~~~

Measured by the two steps of ``make synth-boot``: the flow's synthesis (the command that
``syn/synth.sh`` runs, on the same configuration file) and the timing step
(``OMR_TIMING_ONLY=1 syn/synth.sh boot``). Synthesis took 62 minutes on a shared, loaded
machine, most of it in the flow's ABC mapping.

====================================  ==================================================
figure                                value
====================================  ==================================================
standard cells and macros             1,046,809 instances (1,046,757 cells, 52 macros)
flops                                 193,658 (DFFHQx4)
area (Yosys, Liberty)                 190,557 um2
area (LEF outlines, macros included)  191,698 um2: logic 76,496, flops 70,588, macros 44,614
setup WNS at WC, core_clk             +645.6 ps (no failing endpoint)
setup WNS at WC, mac_clk              +1,990.5 ps (no failing endpoint)
hold WNS at BC (ideal clocks)         -1.9 ps, 2,031 endpoints (flop to macro data pins)
max slew violations                   a few nets above the 320 ps limit (``erc_synth.txt``)
====================================  ==================================================

Flops by unit (LEF area of the flops in parentheses, um2): ``u_txb`` 35,969 (13,111), ``u_seg``
33,372 (12,164), ``u_resp`` 22,432 (8,177), ``u_rxp`` 17,656 (6,436), ``u_dma`` 17,282
(6,299), ``u_cq`` 11,864 (4,324), ``u_ctx`` 11,760 (4,287), ``u_ktu`` 11,277 (4,111),
``u_obs`` 7,967 (2,904), ``u_retx`` 7,791 (2,840), ``u_desc`` 6,461 (2,355), ``u_sched``
6,103 (2,225), ``u_csr`` 3,341 (1,218), ``omr_top``'s error FIFO 143, unnamed 240 (flops whose
output net lost its RTL name in synthesis, such as re-encoded state registers).

The largest flop arrays: ``u_txb.u_txf`` 18,688 (the TX asynchronous FIFO);
``u_seg.u_wqe.g_bank[*].u_sge_ram`` 16,384 (four 32 x 128 SGE RAMs of exactly 4,096 bits, so
below the wrappers' macro threshold); then RAMs of 2 to 4 Kbit in flops in ``u_resp.u_cls``,
``u_ktu``, ``u_cq``, ``u_rxp.u_vrd``, ``u_dma.u_rd_drain``, and the counter and snapshot arrays
of ``u_obs`` (3,072 each).

Ten worst setup paths at WC (``setup_synth.paths.txt``), all met:

=====  ======================================  ==============================================
slack  startpoint                              endpoint
=====  ======================================  ==============================================
645.6  an unnamed flop (``u_resp``)            ``u_resp.u_eng.u_pkq.ram_cnt_reg[1]``
647.7  ``u_desc.u_sq.u_rec_ram.rdata[26]``     ``u_desc.u_sq.u_rec_ram.mem_reg[7][49]``, and
                                               the same register's words 1 to 6 (6 paths)
650.7  ``u_desc.u_sq.u_rec_ram.rdata[26]``     ``u_desc.u_sq.u_rec_ram.mem_reg[0][49]``
657.0  ``u_desc.u_sq.u_rec_ram.rdata[26]``     ``u_desc.u_sq.u_rec_ram.mem_reg[7][54]``
=====  ======================================  ==============================================

The worst path is a control flop of the responder's packet queue driving a buffer chain of ten
stages (fanout about 10 each) into the queue's RAM write enable ``u_resp.u_eng.u_pkq.ram_write``
(fanout 14, 349 ps slew) and from there the RAM count register. The next are the descriptor
cache's SQ record RAM, a flop array, written from its own read data through the record update
logic. The worst mac_clk path is ``m_axis_tx_tready`` (input delay 640 ps) to the TX FIFO's
Gray frame pointer.

enclosure-100g
~~~~~~~~~~~~~~

Not finished at the time of writing: see *What was not run*.

Recommendations
---------------

By unit and path, for the RTL owners. At synthesis boot-25g meets both clocks with about 650 ps
of setup margin before wires; the items below are about size, which decides whether the layout
(``make pnr``) is possible at all, and about the paths that will lose their margin first once
wires and clock skew are added.

``u_txb.u_txf`` (TX asynchronous FIFO, ``rtl/txb/omr_txb.v`` ``TXF_DEPTH``)
   128 entries of a whole beat in flops: 18,688 flops at boot-25g (half of the unit's flops)
   and 73,984 at enclosure-100g, and a 128-way read multiplexer of 146 or 578 bits on mac_clk.
   The frame is complete in the TX packet buffer before it is eligible, and core_clk moves more
   bytes per second than mac_clk, so the FIFO can run cut-through at the frame's first beat with
   a depth that covers the synchronizer latency and the packet buffer's read bubbles (16 to 32
   entries), or its storage can go to the ``fakeregfile`` macros, which have separate write and
   read clocks, through a two-clock RAM wrapper in ``rtl/common``. The same holds, at 16
   entries, for ``u_rxp.u_rxf``.

``u_seg.u_wqe`` (SGE RAMs) and the other RAMs of 1 to 4 Kbit
   ``FLOP_MAX_BITS = 4096`` keeps every array up to 4 Kbit in flops. A macro is about ten times
   denser than DFFHQx4 flops (fakeregfile_32x46: 82 um2 for 1,472 bits; the same bits in flops:
   537 um2), so lowering the wrappers' threshold to 1 Kbit would move 19 wrapper RAMs of 1.4 to
   4 Kbit at boot-25g (55,472 bits: the four SGE banks, ``u_rxp.u_vrd``, ``u_resp.u_cls``,
   ``u_cq``, ``u_ktu``, ``u_seg``, ``u_sched``, ``u_rxp.u_regs``, ``u_resp.u_scr``) to macros,
   less the hold register each tiling adds, with their read multiplexers. Arrays outside the
   wrappers of 1 to 4 Kbit: ``u_cq.u_wr.u_df`` and ``u_txb.u_ing_req.u_pendq`` (``omr_sync_fifo``
   rings), ``u_obs`` counters and snapshots, ``u_retx.u_fwd.st_reg``.

``u_resp.u_eng.u_pkq`` (worst setup path)
   The RAM write enable is decoded from a high-fanout control register through a ten-stage
   buffer chain and then drives 14 loads at 349 ps slew. Register the write enable (and the
   count update it gates) one cycle earlier, or duplicate the source register, so the decode
   and the fanout sit in different cycles.

``u_desc.u_sq.u_rec_ram`` (SQ record RAM, read-modify-write in one cycle)
   The record is read, updated and written back through flops with the update logic between
   ``rdata`` and the write port. Above 4 Kbit this RAM becomes a macro, whose read takes about
   220 ps of its own; the update should then get its own pipeline stage (read, update register,
   write) with a bypass for back-to-back updates of one record.

What was not run
----------------

- enclosure-100g: see its section above.
- No layout (``make pnr``): ``syn/config_boot.mk`` carries the layout settings, not yet run.
  boot-25g has 1,046,809 cells, far past the requirements' 40,000, so the layout is unit by unit;
  at the sizes above even single units (``u_txb``, ``u_seg``) are 150,000 to 200,000 cells,
  beyond what this flow routes in a working session on the shared machines. The size
  recommendations above come first.
- Unit-by-unit synthesis (``make synth-unit``) was not run. It needs ``syn/omr.sdc`` to accept a
  unit's clock port ``clk``, which it does not yet do.
- No timing with wires: figures are of the synthesized netlist with ideal clocks and no wire
  load; ASAP7 wires add delay after placement. The resizer's pre-placement repair of the slew
  violations was tried on boot-25g and stopped for lack of memory on the shared machine; it is
  not part of the targets.
- No gate-level simulation of the synthesized netlist.
