"""Frame layout of the Transport format chapter, for the Python checks and generators.

The values are typed from the specification (Transport format: Frame, Transport header,
Opcodes, ACK/NAK syndrome); nothing here is taken from the RTL.
"""
import struct
import zlib

UDP_PORT_RESET = 0x4F52
TH_LEN = 32
CRC_LEN = 4

OPC_WRITE_FIRST, OPC_WRITE_MIDDLE, OPC_WRITE_LAST = 0x00, 0x01, 0x02
OPC_WRITE_LAST_IMM, OPC_WRITE_ONLY, OPC_WRITE_ONLY_IMM = 0x03, 0x04, 0x05
OPC_SEND_FIRST, OPC_SEND_MIDDLE, OPC_SEND_LAST = 0x08, 0x09, 0x0A
OPC_SEND_LAST_IMM, OPC_SEND_ONLY, OPC_SEND_ONLY_IMM = 0x0B, 0x0C, 0x0D
OPC_READ_REQ = 0x10
OPC_READ_RSP_FIRST, OPC_READ_RSP_MIDDLE, OPC_READ_RSP_LAST = 0x11, 0x12, 0x13
OPC_READ_RSP_ONLY = 0x14
OPC_ACK = 0x18

# Payload rule per opcode: "mtu" exactly MTU bytes, "last" 1..MTU, "only" 0..MTU, "none" 0.
PAYLOAD_RULE = {
    OPC_WRITE_FIRST: "mtu", OPC_WRITE_MIDDLE: "mtu", OPC_WRITE_LAST: "last",
    OPC_WRITE_LAST_IMM: "last", OPC_WRITE_ONLY: "only", OPC_WRITE_ONLY_IMM: "only",
    OPC_SEND_FIRST: "mtu", OPC_SEND_MIDDLE: "mtu", OPC_SEND_LAST: "last",
    OPC_SEND_LAST_IMM: "last", OPC_SEND_ONLY: "only", OPC_SEND_ONLY_IMM: "only",
    OPC_READ_REQ: "none", OPC_READ_RSP_FIRST: "mtu", OPC_READ_RSP_MIDDLE: "mtu",
    OPC_READ_RSP_LAST: "last", OPC_READ_RSP_ONLY: "only", OPC_ACK: "none",
}
SYNDROMES = {0x00, 0x60, 0x61, 0x62, 0x63} | set(range(0x20, 0x40))
FLAG_ACKREQ = 0x80
FLAGS_DEFINED = 0xE0  # ack request, solicited event, retransmission


def crc32(data):
    """CRC-32 of the trailer: zlib's crc32 over transport header and payload."""
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def trailer(th_and_payload):
    """The 4-byte trailer, least significant byte first."""
    return struct.pack("<I", crc32(th_and_payload))


def transport_header(opcode, dqpn, psn, flags=0, raddr=0, rkey=0, length=0, imm=0,
                     msn=None, offset=None, syndrome=None):
    """The fixed 32-byte transport header (big-endian fields)."""
    th = bytearray(TH_LEN)
    th[0] = opcode
    th[1] = flags
    struct.pack_into(">I", th, 4, dqpn & 0xFFFFFF)
    struct.pack_into(">I", th, 8, psn & 0xFFFFFF)
    if msn is not None:
        struct.pack_into(">I", th, 12, msn & 0xFFFFFF)
        struct.pack_into(">I", th, 16, offset or 0)
    else:
        struct.pack_into(">Q", th, 12, raddr)
    if syndrome is not None:
        th[16] = syndrome
    struct.pack_into(">I", th, 20, rkey)
    struct.pack_into(">I", th, 24, length)
    struct.pack_into(">I", th, 28, imm)
    return bytes(th)


def parse_th(th):
    """Fields of a transport header as a dict."""
    return {
        "opcode": th[0], "flags": th[1], "rsvd": struct.unpack_from(">H", th, 2)[0],
        "dqpn": struct.unpack_from(">I", th, 4)[0], "psn": struct.unpack_from(">I", th, 8)[0],
        "raddr": struct.unpack_from(">Q", th, 12)[0], "syndrome": th[16],
        "rkey": struct.unpack_from(">I", th, 20)[0], "length": struct.unpack_from(">I", th, 24)[0],
        "imm": struct.unpack_from(">I", th, 28)[0],
    }


def read_cfg(path):
    """The configuration the simulation wrote beside a dump: node and QP lines, aborted frames."""
    node, qps, aborted = None, [], set()
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            kv = {}
            for w in words[1:]:
                if "=" in w:
                    k, v = w.split("=", 1)
                    kv[k] = int(v, 0)
            if words[0] == "node":
                kv["label"] = words[1]
                node = kv
            elif words[0] == "qp":
                qps.append(kv)
            elif words[0] == "aborted":
                aborted.add(int(words[1]))
            else:
                raise ValueError(f"{path}: cannot parse: {line.strip()}")
    if node is None:
        raise ValueError(f"{path}: no node line")
    return node, qps, aborted
