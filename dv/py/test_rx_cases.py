"""The committed malformed-RX case files are what dv/py/gen_malformed_rx.py writes today, and
each spoiled frame differs from a valid one in the way its reason says (checked with scapy and
zlib, independently of the generator's own construction)."""
import os
import struct

from scapy.all import IP, UDP, Ether

import gen_malformed_rx as gen
import omr_wire as w


def committed(cfg):
    path = os.path.join(gen.ROOT, "dv", "tests", "cases", f"malformed_rx_{cfg}.txt")
    assert os.path.exists(path), f"{path} is missing: run python3 dv/py/gen_malformed_rx.py"
    with open(path) as f:
        return f.read()


def test_cases_current():
    for cfg, mtu in gen.CONFIGS.items():
        assert committed(cfg) == gen.render(cfg, mtu), \
            f"malformed_rx_{cfg}.txt differs from the generator's output: regenerate it"


def _ip_ok(p):
    q = p.copy()
    del q[IP].chksum
    return Ether(bytes(q))[IP].chksum == p[IP].chksum


def _udp_ok(p):
    q = p.copy()
    del q[UDP].chksum
    return Ether(bytes(q))[UDP].chksum == p[UDP].chksum


def _crc_ok(p):
    body = bytes(p[UDP].payload)
    return body[-4:] == struct.pack("<I", w.crc32(body[:-4]))


def test_cases_spoiled_as_named():
    for cfg in gen.CONFIGS:
        seen = []
        for line in committed(cfg).splitlines():
            if line.startswith("#"):
                continue
            _, kind, reason, mac_err, hexbytes = line.split()
            assert reason == gen.REASON[kind], f"{cfg} {kind}: reason {reason}"
            raw = bytes.fromhex(hexbytes)
            p = Ether(raw)
            seen.append(kind)
            reason = kind
            if reason == "truncated":
                assert p[IP].len > len(raw) - 14
                continue
            checks = {"ip": _ip_ok(p), "udp": _udp_ok(p), "crc": _crc_ok(p)}
            bad = {"ip_csum": "ip", "udp_csum": "udp", "crc": "crc"}.get(reason)
            for k, ok in checks.items():
                assert ok == (k != bad), f"{cfg} {reason}: {k} check {'passes' if ok else 'fails'}"
            assert (reason == "ip_options") == (p[IP].ihl != 5), f"{cfg} {reason}: IHL {p[IP].ihl}"
            assert (reason == "ip_fragment") == bool(int(p[IP].flags) & 1)
            assert (reason == "dst_mac") == (p.dst != gen.B_MAC)
            assert (reason == "dst_ip") == (p[IP].dst != gen.B_IP)
            th = w.parse_th(bytes(p[UDP].payload)[:w.TH_LEN])
            assert (reason == "unknown_qpn") == (th["dqpn"] != gen.QPN_B)
            assert (reason == "mac_err") == (mac_err == "1")
            assert (reason == "too_long") == (th["length"] > gen.CONFIGS[cfg])
        assert seen[-1] == "valid" and len(set(seen)) == len(seen), f"{cfg}: kinds {seen}"
