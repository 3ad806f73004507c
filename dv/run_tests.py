#!/usr/bin/env python3
"""Test runner: builds and runs the tests listed in dv/tests.txt and every dv/**/tests.txt.

A test line is `<name> <top> <file list> [+plusarg ...] [-Ddefine ...]` or
`<name> pytest <path> [NAME=VALUE ...]` (environment variables of the pytest run); `#` starts
a comment. Each distinct (top, file list, defines) is compiled once with Verilator into
build/test/<build>/. A simulation runs with +pcap_dir=build/test/<build>/<name>, a folder of
its own that is emptied before the run (its dumps and their check). A simulation passes only
if it exits 0, prints a line `TEST PASSED` and prints no line with `TEST FAILED`, `%Error`,
`%Fatal` or `Assertion failed`. A pytest line passes if pytest exits 0. Tests named in
dv/known_failing.txt are run and reported KNOWN-FAIL or UNEXPECTED-PASS, and do not fail the run.
"""
import argparse
import concurrent.futures as cf
import fnmatch
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_ROOT = os.path.join("build", "test")
# The C++ of a top-level build is large; light optimisation keeps its compile within minutes
# (the simulations are short, so their run time matters less than the compile).
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Irtl/include", "-Idv",
                   "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
                   "--MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
BAD_LINE = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed")
PASS_LINE = re.compile(r"^TEST PASSED\b", re.M)


class Test:
    def __init__(self, name, top, flist, plusargs, defines, env=None):
        self.name, self.top, self.flist = name, top, flist
        self.plusargs, self.defines = plusargs, defines
        self.env = env or {}
        self.build = None


def parse_tests(path):
    """Returns (tests, errors); every unparsed line is an error."""
    tests, errors = [], []
    with open(path) as f:
        for num, line in enumerate(f, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            where = f"{path}:{num}"
            if (len(words) >= 3 and words[1] == "pytest" and
                    all(re.fullmatch(r"[A-Z_][A-Z0-9_]*=\S+", w) for w in words[3:])):
                tests.append(Test(words[0], "pytest", words[2], [], [],
                                  dict(w.split("=", 1) for w in words[3:])))
            elif len(words) >= 3 and all(w[0] == "+" or w.startswith("-D") for w in words[3:]):
                tests.append(Test(words[0], words[1], words[2],
                                  [w for w in words[3:] if w[0] == "+"],
                                  [w for w in words[3:] if w.startswith("-D")]))
            else:
                errors.append(f"{where}: cannot parse: {line.strip()}")
    names = [t.name for t in tests]
    errors += [f"{path}: duplicate test name {n}" for n in sorted(set(names))
               if names.count(n) > 1]
    return tests, errors


def parse_known(path):
    known, errors = {}, []
    if os.path.exists(path):
        with open(path) as f:
            for num, line in enumerate(f, 1):
                words = line.split("#", 1)[0].split(None, 1)
                if len(words) == 1:
                    errors.append(f"{path}:{num}: test {words[0]} has no reason")
                elif words:
                    known[words[0]] = words[1].strip()
    return known, errors


def flist_size(path, depth=0):
    """Number of source files a file list names, nested -f lists included (a build's size)."""
    n = 0
    try:
        with open(os.path.join(ROOT, path)) as f:
            for line in f:
                words = line.split("//", 1)[0].split()
                if len(words) == 2 and words[0] == "-f" and depth < 8:
                    n += flist_size(words[1], depth + 1)
                elif len(words) == 1 and not words[0].startswith("-"):
                    n += 1
    except OSError:
        pass
    return n


def build_name(top, flist, defines):
    tag = "".join("-" + re.sub(r"[^A-Za-z0-9_]+", "_", d[2:]) for d in defines)
    return top + tag


def run_group(cmd, out, env, timeout):
    """Runs cmd in a process group of its own, output to the file out; returns its exit code,
    or None after a time-out, when the whole group (make and the compilers under Verilator
    included) is killed so that nothing keeps writing into the build folder."""
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, env=env,
                            stdin=subprocess.DEVNULL, start_new_session=True)
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        return None


def compile_build(top, flist, defines, outdir, jobs=1, timeout=1200):
    """Compiles one Verilator binary; returns (ok, log path, binary path).

    Where ccache is installed, the C++ compiles go through it (cache in build/ccache), so the
    Verilator runtime library is compiled once for all builds."""
    os.makedirs(os.path.join(ROOT, outdir), exist_ok=True)
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(ROOT, "build", "ccache"))
    log = os.path.join(outdir, "build.log")
    cmd = (["verilator"] + VERILATOR_FLAGS + defines +
           ["-j", str(jobs), "--top-module", top, "-Mdir", outdir, "-o", "V" + top,
            "-f", flist])
    with open(os.path.join(ROOT, log), "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        rc = run_group(cmd, out, env, timeout)
        if rc is None:
            out.write(f"\nbuild timed out after {timeout} s\n")
            rc = -1
    return rc == 0, log, os.path.join(outdir, "V" + top)


def seed_of(test):
    for p in test.plusargs:
        if p.startswith("+seed="):
            return p.split("=", 1)[1]
    return "1"


def run_test(test, binary, timeout):
    """Runs one test; returns (ok, reason, log path)."""
    if test.top == "pytest":
        log = os.path.join(BUILD_ROOT, "pytest", test.name + ".log")
        cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", test.flist]
    else:
        log = os.path.join(BUILD_ROOT, test.build, test.name + ".log")
        own = os.path.join(BUILD_ROOT, test.build, test.name)
        shutil.rmtree(os.path.join(ROOT, own), ignore_errors=True)
        os.makedirs(os.path.join(ROOT, own))
        cmd = ([binary] + test.plusargs + ["+pcap_dir=" + own] +
               ["+verilator+seed+" + seed_of(test), "+verilator+rand+reset+2"])
    os.makedirs(os.path.dirname(os.path.join(ROOT, log)), exist_ok=True)
    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1", **test.env)
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL, timeout=timeout, env=env)
        text, rc = proc.stdout.decode(errors="replace"), proc.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") + f"\ntimed out after {timeout} s\n"
        rc = None
    with open(os.path.join(ROOT, log), "w") as f:
        f.write(" ".join(cmd) + "\n" + text)
    if rc is None:
        return False, "timeout", log
    if rc != 0:
        return False, f"exit {rc}", log
    if test.top == "pytest":
        return True, "", log
    bad = [l for l in text.splitlines() if BAD_LINE.search(l)]
    if bad:
        return False, bad[0].strip()[:80], log
    if not PASS_LINE.search(text):
        return False, "no TEST PASSED line", log
    return True, "", log


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--list", action="append",
                    help="test list (repeatable); default dv/tests.txt and every dv/**/tests.txt")
    ap.add_argument("--known", default="dv/known_failing.txt")
    ap.add_argument("--tests", default="*", help="glob over test names")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--timeout", type=int, default=600, help="seconds per test")
    args = ap.parse_args()
    os.chdir(ROOT)

    lists = args.list or list(dict.fromkeys(
        ["dv/tests.txt"] + sorted(glob.glob("dv/**/tests.txt", recursive=True))))
    tests, errors = [], []
    for path in lists:
        more, errs = parse_tests(path)
        tests += more
        errors += errs
    all_names = [t.name for t in tests]
    errors += [f"duplicate test name {n} across lists" for n in sorted(set(all_names))
               if all_names.count(n) > 1]
    known, kerrors = parse_known(args.known)
    errors += kerrors
    tests = [t for t in tests if fnmatch.fnmatchcase(t.name, args.tests)]
    if not tests:
        errors.append(f"no test in {', '.join(lists)} matches '{args.tests}'")
    builds = {}
    for t in tests:
        if t.top != "pytest":
            key = (t.top, t.flist, tuple(t.defines))
            builds.setdefault(key, []).append(t)
    names = {}
    for key in builds:
        name = build_name(*key)
        names[name] = names.get(name, 0) + 1
        name = name if names[name] == 1 else f"{name}-{names[name]}"
        for t in builds[key]:
            t.build = name

    jobs = max(1, args.jobs)
    # Verilator splits a build's C++ into as many compile units as it gets make jobs, so a large
    # build given one job compiles as one huge unit: the builds at least half the size of the
    # largest get half the jobs (at least two), start first after the first build, and the
    # small ones get one each.
    sizes = {key: flist_size(key[1]) for key in builds}
    big = max(sizes.values(), default=0)

    def build_jobs(key):
        return max(2, jobs // 2) if sizes[key] * 2 >= big and len(builds) > 1 else 1
    results = {}
    t_start = time.time()

    def report(test, ok, reason, log, secs):
        if test.name in known:
            word = "UNEXPECTED-PASS" if ok else "KNOWN-FAIL"
        else:
            word = "PASS" if ok else "FAIL"
        results[test.name] = word
        extra = f"  ({reason})" if reason else ""
        print(f"{word:<15} {test.name:<32} {secs:7.1f}s  {log}{extra}", flush=True)

    def do_build(key, build_jobs):
        top, flist, defines = key
        outdir = os.path.join(BUILD_ROOT, builds[key][0].build)
        return compile_build(top, flist, list(defines), outdir, build_jobs)

    def do_test(test, binary):
        t0 = time.time()
        ok, reason, log = run_test(test, binary, args.timeout)
        return test, ok, reason, log, time.time() - t0

    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        # The first build runs alone, to fill the compiler cache with the runtime library.
        keys = list(builds)
        pending = {pool.submit(do_build, key, jobs): ("build", key) for key in keys[:1]}
        waiting = sorted(keys[1:], key=lambda k: -sizes[k])
        while pending:
            done, _ = cf.wait(pending, return_when=cf.FIRST_COMPLETED)
            for fut in done:
                kind, what = pending.pop(fut)
                if kind == "build":
                    for key in waiting:
                        pending[pool.submit(do_build, key, build_jobs(key))] = ("build", key)
                    waiting = []
                    ok, log, binary = fut.result()
                    for t in builds[what]:
                        if ok:
                            pending[pool.submit(do_test, t, binary)] = ("test", t)
                        else:
                            report(t, False, "build failed", log, 0.0)
                else:
                    report(*fut.result())
        # Python checks read the dumps the simulations write, so they run after every simulation.
        py = [pool.submit(do_test, t, None) for t in tests if t.top == "pytest"]
        for fut in py:
            report(*fut.result())

    for e in errors:
        print(f"FAIL            {e}")
    if args.tests == "*" and args.list == ap.get_default("list"):
        for name in sorted(set(known) - {t.name for t in tests}):
            print(f"notice: {args.known} names {name}, which is not in {args.list}")
    counts = {w: list(results.values()).count(w)
              for w in ("PASS", "FAIL", "KNOWN-FAIL", "UNEXPECTED-PASS")}
    passed = counts["PASS"] + counts["UNEXPECTED-PASS"]
    failed = counts["FAIL"] + len(errors)
    print(f"{counts['KNOWN-FAIL']} known-fail, {counts['UNEXPECTED-PASS']} unexpected-pass "
          f"(listed in {args.known}); {time.time() - t_start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
