Transport format
================

Omaha-RNIC carries a proprietary reliable-connection transport in UDP over IPv4 over Ethernet II,
with an optional 802.1Q tag. It is not RoCE and claims no interoperability. The shared
definitions header names every offset, opcode and code of this chapter (``OMR_TH_*``,
``OMR_OPC_*``, ``OMR_SYN_*``).

Frame
-----

=========================  ======  =================================================================
part                       bytes   content
=========================  ======  =================================================================
Ethernet II                14      destination MAC, source MAC (``MAC_LO/HI`` register), EtherType
802.1Q tag (optional)      4       TPID 0x8100, PCP/DEI/VID from the QP context; EtherType follows
IPv4                       20      version 4, IHL 5, TOS from the QP context, total length, ID 0,
                                   DF set, fragment offset 0, TTL (``TTL`` register), protocol 17,
                                   header checksum, source (``IP`` register), destination (context)
UDP                        8       source port from the QP context, destination port ``UDP_PORT``
                                   register (reset value 0x4F52), length, checksum
transport header           32      below
payload                    0-MTU   Write, Send and read-response data; none for ACK and Read request
CRC-32 trailer             4       IEEE 802.3 CRC-32 (as zlib ``crc32``) over transport header and
                                   payload, least significant byte first
=========================  ======  =================================================================

Multi-byte header fields are big-endian. The UDP checksum covers the pseudo-header, the UDP
header, the transport header, the payload and the CRC trailer; it is always sent (never zero).
Without a tag the headers before the payload take 74 bytes (``OMR_HDRS_LEN``); a 64-byte Write
frame is 142 bytes, three beats at 512 bits.

Receive rules: IPv4 with IHL other than 5, a fragment (MF set or nonzero offset) or another IP
version is a counted drop; a UDP checksum of zero is a counted drop (it is always sent). Frames
whose UDP destination port differs from ``UDP_PORT``, and non-IPv4 frames, are raw-queue frames.

Transport header
----------------

One fixed 32-byte layout for every opcode, so that parse and build need no opcode-dependent
shifting; fields an opcode does not use are zero when sent and ignored when received.

======  =====  ===============  ==============================================================
offset  bytes  field            used by
======  =====  ===============  ==============================================================
0       1      opcode           all
1       1      flags            bit 7 ack request; bit 6 solicited event; bit 5 retransmission
                                (informational); others zero
2       2      reserved
4       4      destination QPN  all; bits [23:0], [31:24] zero
8       4      PSN              all; bits [23:0], [31:24] zero
12      8      remote address   Write (each packet: the address of its own first byte), Read
                                request (the address of the first byte to read)
12      4      MSN              Send (bits [23:0], in bytes 13..15): the message sequence number
                                of the Send; ACK: the responder's MSN
16      4      byte offset      Send: offset of this packet's payload in the message
16      1      syndrome         ACK (below)
20      4      key              Write, Read request: the remote key (rkey)
24      4      length           Write, Send: the message length; Read request: bytes to read;
                                read response: zero
28      4      immediate        Write and Send with immediate: the immediate data, in every
                                packet of the message (the receiver uses the last packet's)
======  =====  ===============  ==============================================================

Offsets 12..19 carry the remote address in Write and Read-request packets and the MSN and byte
offset in Send packets: the opcode says which.

Every data packet is placeable on its own, as selective repeat requires: each Write packet
carries its own remote address and key; each Send packet carries its message's MSN and its byte
offset; each read response carries its PSN, from which the requester derives the offset
(``(PSN - first PSN of the Read) * MTU``).

The MSN of a Send is the number of earlier messages on the QP that consume a receive WQE (Sends
and Writes with immediate), modulo 2^24. The responder maps it to its receive WQE: RQ index =
RQ consumer index + (packet MSN - responder MSN) x the queue's receive WQE stride (*DRAM
structures*, RQ ring: 1, 2, 4 or 8 blocks per WQE), without reading the WQEs between. The
responder's MSN, carried in every ACK, counts the messages it has completed that consumed a
receive WQE, so it and the RQ consumer index advance together, one stride per message.

Opcodes
-------

=====  ====================  ========================================
value  name                  payload
=====  ====================  ========================================
0x00   WRITE_FIRST           MTU bytes
0x01   WRITE_MIDDLE          MTU bytes
0x02   WRITE_LAST            1..MTU bytes
0x03   WRITE_LAST_IMM        1..MTU bytes
0x04   WRITE_ONLY            0..MTU bytes
0x05   WRITE_ONLY_IMM        0..MTU bytes
0x08   SEND_FIRST            MTU bytes
0x09   SEND_MIDDLE           MTU bytes
0x0A   SEND_LAST             1..MTU bytes
0x0B   SEND_LAST_IMM         1..MTU bytes
0x0C   SEND_ONLY             0..MTU bytes
0x0D   SEND_ONLY_IMM         0..MTU bytes
0x10   READ_REQ              none
0x11   READ_RSP_FIRST        MTU bytes
0x12   READ_RSP_MIDDLE       MTU bytes
0x13   READ_RSP_LAST         1..MTU bytes
0x14   READ_RSP_ONLY         0..MTU bytes
0x18   ACK                   none
=====  ====================  ========================================

A Read request of ``n`` bytes consumes ``max(1, ceil(n / MTU))`` PSNs: its responses carry the
PSNs from the request's PSN on.

Opcode sequence
---------------

The packets of one message on a QP carry consecutive PSNs: a FIRST, any number of MIDDLEs and a
LAST (LAST or LAST_IMM), or one ONLY (ONLY or ONLY_IMM); the requester starts a message only
after the previous one's last packet. A Read request counts as an ONLY. The responder checks
each packet it takes in order (the expected PSN, or under selective repeat the packet that
becomes in order) against the opcode family of the message in progress on the queue (Write,
Send or none; the responder context keeps it as OPSEQ):

========================  ==================================  ================================
packet                    valid when                          message in progress after it
========================  ==================================  ================================
FIRST                     no message in progress              its family
MIDDLE                    a message of the same family        unchanged
LAST, LAST_IMM            a message of the same family        none
ONLY, ONLY_IMM, READ_REQ  no message in progress              none
========================  ==================================  ================================

So a MIDDLE or LAST with no FIRST in progress, a FIRST or ONLY while a message is in progress,
and a Send packet in the middle of a Write message (or the reverse) are invalid requests: the
responder answers NAK invalid (0x61) with the packet's PSN, reports ``OMR_ERR_REM_INV`` and the
queue goes to the error state. A packet refused for any other reason (duplicate, out of
sequence, RNR NAK) does not change the message in progress.

ACK/NAK syndrome
----------------

Byte 16 of an ACK: bits [7:5] the code, bits [4:0] its value.

=========  ============  ===========================================================
value      name          meaning of the ACK's PSN
=========  ============  ===========================================================
0x00       ACK           every PSN up to and including this one was received in order
0x20-0x3F  RNR NAK       receiver not ready for this PSN; bits [4:0] the RNR delay code
0x60       NAK sequence  this PSN (the expected one) is missing
0x61       NAK invalid   this PSN carried an invalid request
0x62       NAK access    this PSN failed the responder's key, PD, bounds or rights check
0x63       NAK op        this PSN failed at the responder for another reason (AXI error)
=========  ============  ===========================================================

The RNR delay code ``d`` asks for a wait of ``(d + 1) * 8`` timer ticks.

PSN arithmetic
--------------

PSNs are 24-bit and wrap. ``a`` is before ``b`` when ``(b - a) mod 2^24`` is in
``1 .. 2^23 - 1``. Windows are at most 2^23 packets; selective repeat windows are at most 128
packets (the responder's bitmap).
