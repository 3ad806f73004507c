"""Cross-check of the CRC-32 unit test against Python's zlib.crc32.

Runs the omr_crc32 unit test (DATA_W 128) on frames written here, and compares both the
test's reference CRC (written from the IEEE 802.3 definition) and the design's result with
zlib.crc32 for every frame.
"""
import os
import random
import subprocess
import sys
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

OUT = os.path.join("build", "test", "pytest", "crc32_zlib")


def frames():
    rng = random.Random(1)
    fixed = [b"123456789", b"\x00", b"\xff", b"\x00" * 64, b"\xff" * 61, bytes(range(256))]
    rand = [bytes(rng.randrange(256) for _ in range(rng.randint(1, 600))) for _ in range(300)]
    return fixed + rand


def test_crc32_matches_zlib():
    ok, log, binary = run_tests.compile_build(
        "omr_crc_csum_tb", "dv/unit/common/omr_crc_csum_tb.f", ["-DTB_DATA_W=128"], OUT, jobs=2)
    assert ok, f"build failed, see {log}"
    data = frames()
    path_in = os.path.join(OUT, "frames.txt")
    path_out = os.path.join(OUT, "results.txt")
    with open(os.path.join(ROOT, path_in), "w") as f:
        f.writelines(frame.hex() + "\n" for frame in data)
    proc = subprocess.run([binary, f"+frames_in={path_in}", f"+results_out={path_out}"],
                          cwd=ROOT, capture_output=True, text=True, timeout=300,
                          stdin=subprocess.DEVNULL)
    assert proc.returncode == 0 and "TEST PASSED" in proc.stdout, proc.stdout + proc.stderr
    with open(os.path.join(ROOT, path_out)) as f:
        rows = [line.split() for line in f if line.strip()]
    assert len(rows) == len(data)
    for n, (frame, (ref, dut)) in enumerate(zip(data, rows)):
        want = zlib.crc32(frame)
        assert int(ref, 16) == want, f"frame {n}: test reference {ref}, zlib {want:08x}"
        assert int(dut, 16) == want, f"frame {n}: design {dut}, zlib {want:08x}"
