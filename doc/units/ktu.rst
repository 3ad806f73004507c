Key and translation unit
========================

``omr_ktu`` (``rtl/ktu``) checks a buffer range against its key entry and translates it into
physical pieces that never cross a 4 KB boundary. Ports are in the *Unit interfaces* chapter;
the key entry and page list layouts are in *DRAM structures*.

Clients
-------

======  ======================  ===============  ==========================================
index   port                    access           result
======  ======================  ===============  ==========================================
0       ``gat`` (segmenter)     local read       ``greq`` to the DMA gather request stream
1       ``rrd`` (responder)     remote read      ``grsp`` to the DMA gather response stream
2       ``rpl`` (responder)     as requested     ``rplr`` back to the responder (no ready)
3       ``rtx`` (requester RX)  as requested     ``rtxr`` back to retransmission (no ready)
======  ======================  ===============  ==========================================

A request covers at most 4096 bytes, so it yields one piece, or two when it crosses a 4 KB page
(physical pages for a contiguous region, virtual pages, which are also physical page boundaries,
for a paged one). A request of length zero passes through unchecked as one zero-length piece
(a packet without payload keeps its place in the gather stream).

Structure
---------

Request queues
   Four entries per client, with three pointers: head (oldest unresolved), issue (next to enter
   the pipeline) and tail. An entry leaves at its last piece. Per-entry flags: first piece
   already emitted (a crossing request that replays emits only its second piece), walk done, and
   walk error.

Lookup pipeline (shared, one piece per cycle)
   * P0: round-robin over clients that have an unissued entry, no walk pending and output space
     for two pieces per entry in flight; reads the key cache (direct mapped on the low bits of
     the key index).
   * P1: compares the cached key (index and tag); computes the offset ``va - base`` (65-bit
     subtract, so a VA below the base borrows) and the page index
     ``(va >> 12) - (base >> 12)``; compares PD and the right the access needs.
   * P2: bounds (``offset + len <= length``), the violation decision, the physical address of a
     contiguous region (``pa + offset``), the 4 KB split, and the page cache read (direct mapped
     on page index XOR key index) for the piece's page. A crossing request holds P2 for one more
     cycle to emit its second piece; P0 and P1 stall then.
   * P3: compares the page cache tag, forms the piece, pushes it to the client's output queue, or
     requests a walk.

Walks (``omr_ktu_walk``)
   A key-entry miss reads 32 bytes at ``KEY_BASE + index * 32``; a page miss reads the 8-byte
   page-list entry. Up to ``KTU_WALKS`` walks are queued; the DMA context client returns them in
   order. A fill writes the cache RAM (taking the port from P0 for that cycle) and sets the valid
   bit.

Non-blocking behaviour and ordering
-----------------------------------

A miss at P3 parks only its client: the client's epoch counter advances, so its later entries
already in P1..P3 are discarded when they reach P3, and its issue pointer returns to the head.
Once the walk's fill arrives the client issues again from the head, in order. Other clients keep
issuing and hitting throughout. Each client has at most one walk pending, so four walks cover
four clients; with fewer walk slots (boot-25g: two) a client whose walk finds the queue full
replays and retries.

An entry whose walk completed and still misses (the DRAM entry's tag differs from the key's)
is a violation, so a bad key costs one walk and never loops.

Invalidation
   ``INVAL_KEY`` clears the valid bit of the key's cache slot (whatever key it holds: a
   conservative drop) and every page cache entry; ``INVAL_ALL`` and ``INVAL_PAGES`` likewise.
   Each bumps a generation counter; a walk that returns under an older generation is not
   installed, and its request replays and walks again, so an entry read before the invalidate
   is never cached after it.

Checks and syndromes
--------------------

A violation is any of: key index not below ``KEY_COUNT``; entry not valid; key tag mismatch
after a walk; PD mismatch; the right missing (local read, local write, remote read, remote write
bits of the entry); the range outside ``[base, base + length)``. The piece is not removed from
its stream: one piece covering the whole request is emitted with ``err`` set and address zero
(the DMA engine contributes zeros and marks the packet). The syndrome is ``OMR_ERR_LOC_PROT`` for
local accesses and ``OMR_ERR_REM_ACC`` for remote ones; a walk that returns SLVERR or DECERR
gives ``OMR_ERR_KEY_WALK``. Violations and walk errors on the two gather clients are also
reported on ``m_err`` with the queue; the placement clients act on the result themselves (the
responder answers NAK access).

Latency and throughput
----------------------

A hit takes five cycles from request acceptance to the output queue's head (queue, P0 to P3,
output queue). The pipeline carries one piece per cycle; a single client issues back to back as
long as its output space allows (two pieces reserved per entry in flight against an output queue
of eight). A crossing request costs one extra cycle. These figures come from the design and a
directed smoke run; no throughput test measures them yet.

Registers (block 0x003000)
--------------------------

======  ==========  ====  ===========================================================
offset  name        mode  content
======  ==========  ====  ===========================================================
0x000   CMD         WO    [2:0] 1 invalidate key ``ARG``, 2 invalidate all keys and pages,
                          3 invalidate all pages, 4 debug read of key cache slot ``ARG``
0x004   ARG         RW    [23:0] key index (slot for a debug read)
0x00C   DBG_STATUS  RO    [0] debug data valid, [1] debug read pending
0x010   DBG_DATA    RO    seven words: the slot's entry {pa, valid, paged, rights, pd,
                          length, va, key index, tag}, least significant word first
======  ==========  ====  ===========================================================

Events
------

=====  ==============================================
bit    event
=====  ==============================================
0      key cache hit
1      key cache miss
2      page cache hit
3      page cache miss
4      walk issued
5      walk returned an AXI error
6      violation
7      replay after a miss
8      request split at 4 KB
=====  ==============================================

Not built
---------

Hit-under-miss within one client (a client's later hits wait for its own walk), and per-key
page invalidation (invalidating one key drops every cached page).
