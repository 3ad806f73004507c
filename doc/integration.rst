Integration guide
=================

Deliverable
-----------

``rtl/`` holds one folder per unit with its file list ``<unit>.f``; ``rtl/omr.f`` lists every
unit's list; ``rtl/top`` holds ``omr_top`` and the two configuration wrappers
``omr_enclosure_100g`` and ``omr_boot_25g``. The include path is ``rtl/include``. Bound
assertion checkers are in ``dv/checkers``: include them in simulation, never in synthesis.

Clocks and resets
-----------------

==========  =========  ================================================================
port        clock      notes
==========  =========  ================================================================
core_clk    400 MHz    every unit, the AXI4 and AXI4-Lite ports, ``irq``
core_rst    core_clk   active high, synchronous; hold at least 4 cycles
mac_clk     312.5 MHz  the MAC side of the TX and RX FIFOs and the AXI4-Stream ports
mac_rst     mac_clk    active high, synchronous; may be asserted while core_clk runs
==========  =========  ================================================================

At power-up hold ``core_rst`` and ``mac_rst`` high together for at least 32 cycles of the
slower clock, with the MAC reset too. The RX FIFO takes a joint reset that long (more than 16
mac_clk cycles of overlap as its write side sees it) as a full reset, after which the MAC's
first beat starts a frame. Every other reset, ``core_rst`` or ``mac_rst`` alone or both
overlapping for a shorter time (at most 8 mac_clk cycles of overlap is always short; between
the two bounds either may apply), is a reset under traffic: the block assumes that the MAC's RX
stream runs on through it.

Frames cut by a reset
   What the block guarantees for a frame that a reset cuts, of either domain or of both
   overlapping in either order:

   * TX (``omr_txb``'s FIFO; its writer, the frame builder, is reset by ``core_rst`` with the
     FIFO's write side). A frame cut by ``core_rst`` ends at the MAC with one beat carrying
     ``tlast`` and ``tuser`` once the reset has crossed (``tvalid`` may drop until then); its
     remaining beats are never sent. A frame cut by ``mac_rst`` (alone or overlapping
     ``core_rst``) gets nothing more from the block: the MAC, reset by ``mac_rst``, discards it;
     the core side drops the rest of it, and the next beat the MAC sees after ``mac_rst`` is
     either a new frame's first beat or one beat with ``tlast`` and ``tuser`` (the abort beat
     owed to the cut frame), which the MAC discards as an aborted frame. No part of a cut
     frame is ever sent as the start of another frame.
   * RX (``omr_rxp``'s FIFO; its writer is the MAC). The FIFO follows the MAC's frames through
     every reset short of a full reset, and after any reset discards the MAC's beats up to and
     including the ``tlast`` of the frame the MAC was inside, so the rest of a cut frame is never
     delivered as a frame, whether the MAC goes on with it or not. After a ``mac_rst`` the part
     of a cut frame that had already crossed ends with an abort beat, and the RX parser drops it
     and counts it as ``MALFORMED`` (cut by the RX FIFO). After a ``core_rst`` the RX parser is
     reset with it and the part it held is gone; the FIFO then owes the cut frame an abort
     beat, which reaches the parser alone and is dropped and counted the same way. A frame
     whose first beat came after the reset is received whole. A MAC that starts a new frame after a reset
     that cut one loses that new frame (it cannot be told from the rest of the cut one), and
     the loss is not counted by the block. After a full reset the MAC must start at a frame
     boundary; if it does not, the fragment reaches the RX parser, whose length and CRC checks
     drop and count it. Frames held whole in the FIFO when a reset flushes it are lost
     without a count, on both paths (*Common cells*, omr_async_fifo).

The two clocks are asynchronous to each other; every crossing is inside ``omr_async_fifo`` and
``omr_sync``. The constraint file declares no clock group: it bounds every path between
``core_clk`` and ``mac_clk`` by a maximum delay of one period of the faster clock (2,500 ps,
clock latency ignored) with a zero minimum, so that the bits of a Gray pointer arrive within one
sampling period of each other. An SoC's constraints must keep these bounds and must not declare
the two clocks as asynchronous clock groups, which would drop them (*Synthesis*, Constraints;
*Common cells*, omr_async_fifo). After ``core_rst`` some units clear their RAM-held state with
a reset sweep; ``STATUS[0]`` reads 1 when every sweep is done, and firmware waits for it before
it creates queues.

Port timing
-----------

All ports are registered at the block boundary on the output side except the combinational
``ready`` signals of valid/ready channels, which follow AXI rules. ``irq`` is a registered level.

The SDC in ``syn/`` times every port against flops of the SoC on the same clock (``mac_clk``
for the MAC client ports and ``mac_rst``, ``core_clk`` for the others):

* Maximum (setup): an input arrives at most a fifth of the period after the clock edge
  (500 ps on ``core_clk``, 640 ps on ``mac_clk``), and an output has a fifth of the period
  left after the port for the SoC's wire and setup time.
* Minimum (hold): zero on both sides. The block's hold timing takes an input to change as
  early as the clock edge itself, so the SoC owes no minimum delay on any input. An output
  changes no earlier than the clock edge at the port, later by only the block's own
  clock-to-output delay: the block gives no further hold margin, so an SoC flop whose hold
  time (with the clock skew between its clock and the block's) exceeds its wire delay from
  the port needs hold padding on the SoC side.

AXI4 manager: INCR bursts of at most 1 KB that never cross 4 KB, always the full bus width,
``AXI_RD_OUT`` reads and ``AXI_WR_OUT`` writes outstanding with distinct IDs, read data accepted
out of order across IDs. The interconnect must return SLVERR or DECERR rather than hang.

AXI4-Stream TX: once a frame has begun, its beats follow on every cycle the MAC asserts
``tready``, except in a frame cut by a ``core_rst`` (its remaining beats are gone; ``tvalid``
may drop until the reset has crossed, and the frame then ends with one beat carrying ``tlast``
and ``tuser``); ``tuser`` on the last beat marks an aborted frame. RX: the MAC may send a beat on any
cycle; there is no ``tready``.

Memory map
----------

The AXI4-Lite port decodes 24 address bits (*Register map*). Firmware places in DRAM the QP
context table, the key table and page lists, SQ and RQ rings, CQ rings and the async event ring
(*DRAM structures*), and programs their bases. ``sw/omr_regs.h`` and ``sw/omr_drv.c`` are a
reference register header and driver.

Bring-up sequence
-----------------

1. Release ``core_rst`` and ``mac_rst``; poll ``STATUS[0]``.
2. Program ``MAC_LO/HI``, ``IP``, ``UDP_PORT``, ``TTL``, ``TICK``, ``CTX_BASE``, ``KEY_BASE``,
   ``KEY_COUNT``, ``DMA_WEIGHTS``; unmask the interrupt vectors in use.
3. Create CQs (completion unit block), register memory (key table entries), create QPs
   (context in DRAM, ``QP_CMD`` INVAL, scheduler queue entry, ``QP_CMD`` ACCEPT; the INVAL
   resets the queue's scheduler producer index to 0, and the entry write, which sets burst,
   class and enable, keeps it, so a queue created again starts at index 0; the INVAL also
   clears requester retransmission's Read placement failure records of the queue, so a queue
   created again never fails a Read with its older incarnation's error). For each
   reliable-connection QP firmware sets RQ_STRIDE from the largest SGE count it will post to
   that RQ, sizes the RQ ring for ``2^RQ_LOG / stride`` receive WQEs, and from then on writes
   each receive WQE at RQ_PI and advances RQ_PI by the stride (*DRAM structures*, RQ ring; the
   reference driver's ``omr_qp_create`` and ``omr_post_recv`` do so). A receive WQE longer
   than the stride fails its message with a bad-WQE error.
4. Set ``CTRL[0]``.

Re-creating a broken QP
-----------------------

An ``OMR_AEV_QP_BROKEN`` event names a queue whose context the context cache could not fill
(``OMR_ERR_CTX_FILL``) or write back (``OMR_ERR_CTX_WB``). The QP is not moved to ERROR and
nothing is flushed: firmware resets and re-creates it.

After ``OMR_ERR_CTX_WB`` the context cache holds the queue in its broken-queue set (*Context
cache*, Errors): every READ or WRITE of the queue's context, a ``QP_CMD`` READ included,
answers a fill error until the queue's INVAL, so no unit runs on the older context that DRAM
kept. The queue may still be linked in the retransmit timer wheel, and its context, which
would say so (TMR_QUEUED), cannot be read. The sequence:

1. ``QP_CMD`` ACCEPT with data 0: RX frames for the QP are dropped.
2. Requester DRAIN of the queue (requester retransmission block, offset 0x000); poll until
   bit 31 reads 0.
3. Wait ``TIMER_SLOTS + 16`` timer ticks (``(TIMER_SLOTS + 16) x TICK`` core_clk cycles:
   1,040 or 80 ticks). Each wheel entry of the queue fires within ``TIMER_SLOTS`` ticks of
   being linked (the wheel's slot rule) and up to 15 ticks late; its context READ answers a
   fill error, so the entry is dropped and not linked again, and nothing links the queue while
   every fill of it fails. Do not shorten the wait by reading the context.
4. The creation sequence: the new context in DRAM, ``QP_CMD`` INVAL, the scheduler queue
   entry, ``QP_CMD`` ACCEPT with data 1. The INVAL also removes the queue from the
   broken-queue set, resets the queue's scheduler entry (producer index 0, no park or mark of
   the older queue: *Doorbell scheduler*, Re-creation), clears requester retransmission's
   Read placement failure records of the queue and marks the queue's SQ and RQ descriptor
   cells invalid, so the new queue, whose rings start again at index 0, never runs
   on the producer index or the WQE blocks of the older one. It ends any segmenter service of
   the older queue still waiting for WQE blocks, which sends nothing, writes no context and
   reports an error to the scheduler (*WQE parser and segmenter*, Stops); the scheduler then
   serves the new queue once, and that service finds no work until firmware posts.

After ``OMR_ERR_CTX_FILL`` the context in DRAM is intact and later fills read it: firmware
drops RX (step 1) and the requester's records (step 2), reads the context until TMR_QUEUED is
clear (the wheel has let the queue go), then creates the QP (step 4).

``QP_STATUS[13:8]`` counts the queues in the broken-queue set and ``QP_STATUS[1]`` is set once
a write-back error found the set full (8 queues): that queue's next fill reads the older
context. Firmware keeps the number of broken QPs not yet re-created below 8.
