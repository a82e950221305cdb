#!/usr/bin/env python3
"""Build and run the Verilator unit tests listed in dv/tests/list.

List format, one test a line, '#' starts a comment:
    name  tb_top  filelist.f  parallel  [+plusarg=value ...]  [+define+NAME=V ...]  [timeout=S]  [known]
Each unique (tb_top, filelist, parallel, defines) is built once.  A test passes
only if the simulator exits 0, prints a line starting with 'TEST PASSED', and
prints no line starting with 'TEST FAILED' and no '%Error' or 'Assertion failed'.
A test marked 'known' is reported as KNOWN-FAIL or XPASS and never fails the run.
With --test, the environment variables DFTS LW SNR SEED FORMAT become plusargs
(+DFTS=... replacing the list's value) and PARALLEL replaces the list's parallel.
"""
import argparse
import ctypes
import hashlib
import json
import os
import shlex
import shutil
import signal
import heapq
import subprocess
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PLANT_VARS = ("DFTS", "LW", "SNR", "SEED", "FORMAT")
WAIVERS = "rtl/lint_waivers.vlt"

# g++ level of the model's fast code (Verilator's OPT_FAST, default -Os) per unit
# testbench and PARALLEL.  A configuration is listed where its tests are short
# enough that the CPU time saved in the build is more than the run time it adds,
# judged from the build and run CPU times of make test.  -O1 builds took as long
# as -Os ones on these testbenches, so -O0 is the only lower level used.  At -O0
# g++ took 4.5 instead of 34 CPU s on a file of the top level's fast code, and 10
# instead of 93 on its largest testbench coroutine.  The top level keeps -Os at
# every PARALLEL.  Its 38 runs at 128 took 2,288 CPU s at -O0 and 302 at -Os,
# while the build took about 100 CPU s at either level from a warm compiler
# cache, and 940 at -Os against 263 at -O0 when its fast code missed the cache.
OPT_FAST = {
    ("tb_mrd_eq", 16): "-O0",
    ("tb_mrd_eq", 128): "-O0",
    ("tb_mrd_eqad", 16): "-O0",
    ("tb_mrd_eqad", 128): "-O0",
    ("tb_mrd_eqad_phase", 16): "-O0",
    ("tb_mrd_nco", 16): "-O0",
    ("tb_mrd_sbps", 16): "-O0",
    ("tb_mrd_sbps", 128): "-O0",
    ("tb_mrd_spread", 16): "-O0",
    ("tb_mrd_spread", 128): "-O0",
    ("tb_mrd_ted_loop", 16): "-O0",
    ("tb_mrd_unwrap", 16): "-O0",
    ("tb_mrd_unwrap", 128): "-O0",
}

# Unit testbenches kept at -Os in make test (make mutants builds them at -O0),
# because their runs at -O0 took longer than their -O0 builds.  Their runs took 350 CPU s at -O0 and
# 115 at -Os.  Their fast code costs 337 CPU s more at -Os when it misses the
# compiler cache, so they save CPU time only while the cache holds it.
LONG_RUNS = {("tb_mrd_cr", 32), ("tb_mrd_ctl", 16), ("tb_mrd_ctl", 64), ("tb_mrd_ctl", 128),
             ("tb_mrd_fest", 16), ("tb_mrd_pilot", 16), ("tb_mrd_ted", 16)}

# Verilator unrolls loops of up to 64 passes by default, which turns the slot and
# stage loops of the datapath into several times more C++ than loops would take.
# The configurations below keep them rolled.  That cut the build of tb_mrd_sbps
# at 16 from 156 to 55 CPU s, with its run from 18 to 16 CPU s, and the build and
# runs of tb_mrd_cr at 16 with coverage from 429 to 293 CPU s.  The top level
# unrolls, because its runs took 1.7 times as long rolled while its build
# saved only 13%.  The unit testbenches at 128 added below took far longer to
# build than to run in a clean-clone CI run with unrolled loops (tb_mrd_cr 815
# against about 60 CPU s, tb_mrd_pilot 145 against 11, tb_mrd_fe 91 against 17,
# tb_mrd_nco 74 against 4); they have not been timed rolled yet.
ROLLED = set(OPT_FAST) | LONG_RUNS | {("tb_mrd_cr", 16), ("tb_mrd_cr", 128), ("tb_mrd_pilot", 128),
                                      ("tb_mrd_fe", 128), ("tb_mrd_nco", 128)}
ROLLED_UNROLL_COUNT = 2

# Line, branch and cover-point counters of --coverage.  The counters keep some
# combinational loops from being split (UNOPTFLAT), and a counter in a function
# that an assertion calls is taken for a side effect of the assertion (SIDEEFFECT)
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT", "-Wno-SIDEEFFECT"]

# The counters made the runs of tb_mrd_cr at 16 (-Os) twice as long, so a run with
# them gets twice its time-out
COVERAGE_SLOWDOWN = 2
# Wall-clock limits are set for 8 CPUs, and CI runs its steps side by side, so
# the Makefile scales every limit by 8/nproc on a smaller machine
TIME_SCALE = float(os.environ.get("MRD_TIME_SCALE") or 1)

# Configurations built without counters even with --coverage.  The top level at
# 128 has the longest runs of make test, which the counters would make about 1.6
# times longer (as at 16), and the unit testbenches at 128 reach the code that
# exists only at 128.  The loop of mrd_eqad with mrd_eq and the carrier-recovery
# chain at 128 are also left out: their runs and builds are the longest of the
# unit testbenches, and the coverage of rtl/ read from the other runs of a CI
# run was the same to the point without them (mrd_unwrap_chain's cover point at
# 128 is hit by cr_unwrap_p128).  The same held for tb_mrd_cr at 16 and 32,
# tb_mrd_ctl at 16 and 64 and tb_mrd_ted at 16, together with the counted files
# of the top level at 16 below.  Their loops are kept rolled anyway, so their
# builds do not grow without the counters.
NO_COVERAGE = {("tb_mrd_top", 128), ("tb_mrd_eqad_loop", 128), ("tb_mrd_cr", 128),
               ("tb_mrd_cr", 16), ("tb_mrd_cr", 32), ("tb_mrd_ctl", 16), ("tb_mrd_ctl", 64),
               ("tb_mrd_ted", 16)}

# The report reads rtl/ only and skips rtl/gen/, and no testbench file holds a
# cover point, so the counters of dv/ and rtl/gen/ are left out of every build.
# They took 15% to 88% of the counter increments of a run.
UNREAD_PREFIXES = ("dv/", "rtl/gen/")

# RTL files without counters in every testbench but their own.  Each adder of
# the constant multipliers of mrd_sbps_rotate sits in a loop over the digits,
# and a counter there keeps Verilator from folding the loop, so these two files
# took over 90% of the counter increments of the top-level and chain runs.
# tb_mrd_sbps keeps their counters, and the coverage of rtl/ read from a CI run
# was the same without the counts of the other testbenches in these files.
UNCOUNTED_FILES = ("rtl/cr/mrd_sbps_rotate.sv", "rtl/cr/mrd_sbps_cost.sv")
UNCOUNTED_KEEP = {"tb_mrd_sbps"}

# The RTL files whose counts in a CI run came only from the top level at 16
# once the builds of NO_COVERAGE had none.  Its build counts these and nothing
# else, which left 2% of the counter increments of its runs.  A line reached
# only from the top level in another file will show as missed in the report.
COUNTED_ONLY = {("tb_mrd_top", 16): ("rtl/common/mrd_pkg.sv", "rtl/cr/mrd_cr_cfg.sv",
                                     "rtl/ctl/mrd_ctl_seq.sv", "rtl/eq/mrd_eqad_taps.sv",
                                     "rtl/fest/mrd_fest_interp.sv", "rtl/top/mrd_top.sv")}


def uncounted_files(top, parallel):
    """Source files of the repository that a counted build of (top, parallel) leaves without counters."""
    only = COUNTED_ONLY.get((top, parallel))
    files = sorted(p.as_posix() for d in ("rtl", "dv") for pattern in ("*.sv", "*.svh")
                   for p in Path(d).rglob(pattern))
    return [f for f in files if f.startswith(UNREAD_PREFIXES)
            or (only is not None and f not in only)
            or (f in UNCOUNTED_FILES and top not in UNCOUNTED_KEEP)]


class Test:
    def __init__(self, name, top, flist, parallel, plusargs, defines, timeout, known, where):
        self.name, self.top, self.flist, self.parallel = name, top, flist, parallel
        self.plusargs, self.defines, self.timeout, self.known = plusargs, defines, timeout, known
        self.where = where

    def key(self):
        return (self.top, self.flist, self.parallel, tuple(self.defines))


def parse_list(path):
    tests, errors = [], []
    for num, raw in enumerate(Path(path).read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path}:{num}"
        known = words[-1] == "known"
        if known:
            words = words[:-1]
        if len(words) < 4 or not words[3].isdigit():
            errors.append(f"{where}: need 'name tb_top filelist parallel [plusargs] [known]'")
            continue
        plusargs, defines, timeout = [], [], None
        for w in words[4:]:
            if w.startswith("+define+") or w.startswith("-D"):
                defines.append(w)
            elif w.startswith("timeout="):
                timeout = float(w.split("=", 1)[1])
            elif w.startswith("+"):
                plusargs.append(w)
            else:
                errors.append(f"{where}: unexpected field '{w}'")
        if any(t.name == words[0] for t in tests):
            errors.append(f"{where}: duplicate test name '{words[0]}'")
        tests.append(Test(words[0], words[1], words[2], int(words[3]), plusargs, defines, timeout,
                          known, where))
    return tests, errors


def set_plusarg(plusargs, name, value):
    out = [p for p in plusargs if not (p == f"+{name}" or p.startswith(f"+{name}="))]
    return out + [f"+{name}={value}"]


LIVE = set()
PR_SET_CHILD_SUBREAPER = 36
# Seconds to wait for the killed processes of a timed-out command to end
KILL_PATIENCE = 30


def stop_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except (ProcessLookupError, PermissionError):
        pass


def adopt_orphans():
    """Become the parent of the orphaned processes below this one (Linux).

    A time-out kills a build's whole session at once, so its make, g++ and
    cc1plus processes die before their parents wait for them, and the CPU time
    they used would be lost with them.  As the child subreaper we get them
    instead and count their time when we reap them.
    """
    try:
        return ctypes.CDLL(None, use_errno=True).prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) == 0
    except (OSError, AttributeError):
        return False


def reap_group(pgid, patience):
    """Reap every finished process of group pgid; returns their CPU seconds.

    Waits up to patience seconds for the group to empty, and with 0 takes only
    the processes that have already ended.
    """
    cpu, deadline = 0.0, time.time() + patience
    while True:
        try:
            pid, _, usage = os.wait4(-pgid, os.WNOHANG)
        except ChildProcessError:
            return cpu
        if pid:
            cpu += usage.ru_utime + usage.ru_stime
        elif time.time() < deadline:
            time.sleep(0.05)
        else:
            return cpu


def interrupted(signum, frame):
    for pid in list(LIVE):
        stop_group(pid)
    os._exit(128 + signum)


def run_timed(cmd, log, timeout, env=None):
    """Run cmd with its output going to the open file log.

    Returns (exit status or "timeout", wall seconds, CPU seconds of the command
    and of every process of its session that has ended).
    """
    start = time.time()
    # A session of its own, so that a time-out also stops the make and g++
    # children of a build
    proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=env,
                            start_new_session=True)
    LIVE.add(proc.pid)
    expired = threading.Event()

    def kill():
        expired.set()
        stop_group(proc.pid)

    timer = threading.Timer(timeout, kill) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    LIVE.discard(proc.pid)
    if expired.is_set():
        stop_group(proc.pid)
    cpu = usage.ru_utime + usage.ru_stime + reap_group(proc.pid, KILL_PATIENCE if expired.is_set() else 0)
    rc = "timeout" if expired.is_set() else proc.returncode
    return rc, time.time() - start, cpu


def build(key, obj_dir, log_path, jobs, timeout, extra_flags, opt_fast=""):
    top, flist, parallel, defines = key
    rolled = ["--unroll-count", str(ROLLED_UNROLL_COUNT)] if (top, parallel) in ROLLED else []
    # Verilator itself on one thread, the C++ compile on the given jobs
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wall", "--build-jobs", str(jobs),
           "--verilate-jobs", "1",
           "--x-assign", "unique", "--x-initial", "unique", "-Mdir", str(obj_dir), "-o", "sim",
           "--top-module", top, f"-GPARALLEL={parallel}"] + rolled
    if Path(WAIVERS).exists():
        cmd.append(WAIVERS)
    obj_dir.mkdir(parents=True, exist_ok=True)
    if "--coverage-line" in extra_flags:
        config = obj_dir / "uncounted.vlt"
        config.write_text("`verilator_config\n" +
                          "".join(f'coverage_off -file "*{f}"\n' for f in uncounted_files(top, parallel)))
        cmd.append(str(config))
    cmd += extra_flags + list(defines) + ["-f", flist]
    if opt_fast:
        cmd += ["-MAKEFLAGS", f"OPT_FAST={opt_fast}"]
    env = dict(os.environ)
    if "OBJCACHE" not in env and shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(cmd) + "\n")
        log.flush()
        rc, wall, cpu = run_timed(cmd, log, timeout, env)
        log.write(f"\n# build exit: {rc} after {wall:.0f}s, {cpu:.0f} CPU s\n")
    return rc == 0 and (obj_dir / "sim").exists(), wall, cpu


def judge(rc, out):
    lines = out.splitlines()
    if rc == "timeout":
        return "timeout"
    if any(ln.startswith("TEST FAILED") for ln in lines):
        return "TEST FAILED line"
    if any("Assertion failed" in ln for ln in lines):
        return "assertion failed"
    if any("%Error" in ln for ln in lines):
        return "%Error in output"
    if rc != 0:
        return f"exit status {rc}" if rc > 0 else f"killed by signal {-rc}"
    if not any(ln.startswith("TEST PASSED") for ln in lines):
        return "no TEST PASSED line"
    return None


def run_one(test, binary, built, build_log, log_path, timeout, coverage_dir=None):
    seed = next(p.split("=", 1)[1] for p in test.plusargs if p.startswith("+SEED="))
    cmd = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + test.plusargs
    if coverage_dir:
        cmd.append(f"+verilator+coverage+file+{coverage_dir / (test.name + '.dat')}")
    with open(log_path, "w") as log:
        log.write(f"# test {test.name} ({test.where}), parallel {test.parallel}\n")
        log.write("$ " + shlex.join(cmd) + "\n")
        if not built:
            log.write(f"# build failed or binary missing: see {build_log}\n")
            return "build failed", 0.0, 0.0
        log.flush()
        head = log.tell()
        rc, wall, cpu = run_timed(cmd, log, timeout)
    with open(log_path, "rb") as log:
        log.seek(head)
        out = log.read().decode(errors="replace")
    reason = judge(rc, out)
    if reason == "timeout":
        reason = f"timeout after {timeout:.0f}s"
    with open(log_path, "a") as log:
        log.write(f"\n# verdict: {'PASS' if reason is None else 'FAIL: ' + reason}"
                  f" ({wall:.0f} s, {cpu:.0f} CPU s)\n")
    return reason, wall, cpu


def cost(test, history):
    """Expected run time, for starting the longest runs first.

    A previous results file gives the CPU seconds of a test.  Otherwise the
    top level at 128 comes first, then the runs given a longer time-out, then
    the widest unit runs.
    """
    if test.name in history:
        return history[test.name]
    top = test.top == "tb_mrd_top"
    return (1e5 if top and test.parallel == 128 else 0) + (test.timeout or 0) * 10 + \
        (100 if top else 0) + test.parallel


class Runner:
    """A fixed set of worker threads that take the queued test of highest cost."""

    def __init__(self, workers, history):
        self.history = history
        self.queue = []
        self.count = 0
        self.open = 0
        self.lock = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for t in self.threads:
            t.start()

    def submit(self, test, fn, *args):
        holder = {"done": threading.Event()}
        with self.lock:
            self.count += 1
            heapq.heappush(self.queue, (-cost(test, self.history), self.count, fn, args, holder))
            self.lock.notify()
        return holder

    def work(self):
        while True:
            with self.lock:
                while not self.queue:
                    self.lock.wait()
                _, _, fn, args, holder = heapq.heappop(self.queue)
            try:
                holder["result"] = fn(*args)
            except Exception as exc:  # reported as the test's failure
                holder["result"] = (f"runner error: {exc}", 0.0, 0.0)
            holder["done"].set()


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("--list", default="dv/tests/list", help="test list (default dv/tests/list)")
    ap.add_argument("--test", action="append", default=[], help="run only this test (repeatable)")
    ap.add_argument("--filter", default="", help="run only tests whose name contains this")
    ap.add_argument("--build-dir", default="build/tests", help="build and log folder")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="parallel workers")
    ap.add_argument("--timeout", type=float, default=float(os.environ.get("TEST_TIMEOUT") or 600),
                    help="wall-clock limit of one test run, seconds (times MRD_TIME_SCALE)")
    ap.add_argument("--build-workers", type=int, default=int(os.environ.get("BUILD_WORKERS") or 0),
                    help="builds at a time (default jobs/2, each with -j jobs/2, or -j jobs alone)")
    ap.add_argument("--build-timeout", type=float, default=1800, help="limit of one build, seconds")
    ap.add_argument("--plusarg", action="append", default=[], help="extra plusarg for every test")
    ap.add_argument("--parallel", type=int, action="append", default=[],
                    help="run only the tests at this PARALLEL (repeatable)")
    ap.add_argument("--opt-fast", default="",
                    help="g++ optimization of the model's fast code for every build (default: the "
                    "OPT_FAST table, else Verilator's -Os)")
    ap.add_argument("--history", default="",
                    help="results file whose CPU times order the runs (default: <build-dir>/results.json)")
    ap.add_argument("--coverage", action="store_true",
                    help="build with line, branch and cover-point coverage and write <build-dir>/coverage/<test>.dat")
    ap.add_argument("--build-only", action="store_true",
                    help="build the configurations of the selected tests and run none of them")
    args = ap.parse_args()
    args.timeout *= TIME_SCALE
    args.build_timeout *= TIME_SCALE
    os.chdir(ROOT)  # list, filelists and --build-dir are relative to the repository root
    # Builds and runs are sessions of their own, so an interrupt stops them here
    signal.signal(signal.SIGINT, interrupted)
    signal.signal(signal.SIGTERM, interrupted)
    if not adopt_orphans():
        print("run_tests.py: no child subreaper, so a timed-out command's CPU time leaves out the "
              "processes it had not waited for", flush=True)

    tests, errors = parse_list(args.list)
    for e in errors:
        print(f"list error: {e}")
    if args.test:
        missing = [n for n in args.test if n not in {t.name for t in tests}]
        for n in missing:
            print(f"FAIL       {n:32s} not in {args.list}")
            errors.append(n)
        tests = [t for t in tests if t.name in args.test]
        for t in tests:
            for var in PLANT_VARS:
                if os.environ.get(var):
                    t.plusargs = set_plusarg(t.plusargs, var, os.environ[var])
            if os.environ.get("PARALLEL"):
                t.parallel = int(os.environ["PARALLEL"])
    tests = [t for t in tests if args.filter in t.name]
    if args.parallel:
        tests = [t for t in tests if t.parallel in args.parallel]
    for t in tests:
        for p in args.plusarg:
            t.plusargs = set_plusarg(t.plusargs, p[1:].split("=", 1)[0], p.split("=", 1)[1]) \
                if "=" in p else t.plusargs + [p]
        if not any(p.startswith("+SEED=") for p in t.plusargs):
            seed = os.environ.get("SEED") or str(zlib.crc32(t.name.encode()) % 1000000 + 1)
            t.plusargs.append(f"+SEED={seed}")

    bdir = Path(args.build_dir)
    history = {}
    history_file = Path(args.history) if args.history else bdir / "results.json"
    if history_file.exists():
        try:
            history = {name: r.get("cpu_seconds", r.get("seconds", 0.0))
                       for name, r in json.loads(history_file.read_text()).items()}
        except (ValueError, AttributeError):
            history = {}
    logs = bdir / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    extra = shlex.split(os.environ.get("VERILATOR_FLAGS", ""))
    coverage_dir = None
    if args.coverage:
        coverage_dir = (bdir / "coverage").resolve()
        # A run of the whole list starts the counts afresh; a partial run
        # replaces the files of its own tests only
        if not (args.test or args.filter or args.parallel):
            shutil.rmtree(coverage_dir, ignore_errors=True)
        coverage_dir.mkdir(parents=True, exist_ok=True)
        for t in tests:
            (coverage_dir / f"{t.name}.dat").unlink(missing_ok=True)

    # Build each unique configuration once, the top-level and widest builds first
    # because they take longest, and start a configuration's tests as soon as its
    # build is done so that short runs fill the cores while long builds go on
    keys = sorted({t.key() for t in tests}, key=lambda k: (k[0] != "tb_mrd_top", -int(k[2]), k))
    # The top-level builds take -j jobs, which also splits their C++ into that many
    # files for g++, and each unit build takes an equal share of the cores
    workers = max(1, min(len(keys), args.build_workers or args.jobs // 2))
    unit_jobs = max(1, args.jobs // workers)
    vjobs = {k: args.jobs if k[0] == "tb_mrd_top" else unit_jobs for k in keys}
    levels = {k: args.opt_fast or OPT_FAST.get((k[0], k[2]), "") for k in keys}
    # -Os is Verilator's own default, so the -Os builds of make test-long share
    # the folders of make test
    levels = {k: "" if level == "-Os" else level for k, level in levels.items()}
    counted = {k: args.coverage and (k[0], k[2]) not in NO_COVERAGE for k in keys}
    flags = {k: extra + (COVERAGE_FLAGS if counted[k] else []) for k in keys}
    # The level is part of the folder name because make does not rebuild objects
    # when only OPT_FAST changes
    names = {k: f"{k[0]}_p{k[2]}_" + hashlib.sha1(repr(
        k + ((levels[k],) if levels[k] else ()) + (("coverage",) if counted[k] else ())).encode())
             .hexdigest()[:8] for k in keys}
    if keys:
        print(f"building {len(keys)} configuration(s), {workers} at a time, -j {args.jobs} for "
              f"the top level and -j {unit_jobs} for units", flush=True)
    results = {}
    builds = {}
    counts = {"PASS": 0, "FAIL": 0, "KNOWN-FAIL": 0, "XPASS": 0}
    built = {}
    runner = Runner(max(1, args.jobs), history)
    with ThreadPoolExecutor(workers) as build_pool:
        build_futs = {build_pool.submit(build, k, bdir / "obj" / names[k], logs / f"build_{names[k]}.log",
                                        vjobs[k], args.build_timeout, flags[k], levels[k]): k for k in keys}
        run_futs = []
        for bf in as_completed(build_futs):
            k = build_futs[bf]
            built[k], wall, cpu = bf.result()
            builds[names[k]] = {"built": built[k], "seconds": round(wall, 1), "cpu_seconds": round(cpu, 1),
                                "opt_fast": levels[k] or "-Os", "coverage": counted[k]}
            print(f"{'BUILT' if built[k] else 'BUILD-FAIL':10s} {names[k]:32s} {wall:6.1f}s "
                  f"{cpu:7.1f} CPU s  {logs / ('build_' + names[k] + '.log')}", flush=True)
            for t in tests:
                if t.key() == k and not args.build_only:
                    run_futs.append((t, runner.submit(
                        t, run_one, t, bdir / "obj" / names[k] / "sim", built[k],
                        logs / f"build_{names[k]}.log", logs / f"{t.name}.log",
                        (t.timeout * TIME_SCALE if t.timeout else args.timeout) *
                        (COVERAGE_SLOWDOWN if counted[k] else 1),
                        coverage_dir if counted[k] else None)))
        for t, fut in sorted(run_futs, key=lambda tf: tests.index(tf[0])):
            fut["done"].wait()
            reason, secs, cpu = fut["result"]
            if reason == "build failed":
                reason += f" ({logs / ('build_' + names[t.key()] + '.log')})"
            status = ("XPASS" if reason is None else "KNOWN-FAIL") if t.known else \
                ("PASS" if reason is None else "FAIL")
            counts[status] += 1
            results[t.name] = {"status": status, "reason": reason or "", "seconds": round(secs, 1),
                               "cpu_seconds": round(cpu, 1), "log": str(logs / f"{t.name}.log"),
                               "build_failed": not built[t.key()], "timeout": "timeout" in (reason or ""),
                               "build_log": str(logs / f"build_{names[t.key()]}.log")}
            print(f"{status:10s} {t.name:32s} {secs:6.1f}s {cpu:7.1f} CPU s  {logs / (t.name + '.log')}"
                  + (f"  ({reason})" if reason else ""), flush=True)
    # Written whole and renamed, because the mutants of make ci wait for it
    if not args.build_only:
        (bdir / "results.json.tmp").write_text(json.dumps(results, indent=1) + "\n")
        (bdir / "results.json.tmp").replace(bdir / "results.json")
    (bdir / "builds.json").write_text(json.dumps(builds, indent=1) + "\n")

    if args.build_only:
        failed = sum(1 for b in builds.values() if not b["built"]) + len(errors)
        print(f"{len(builds) - failed} built, {failed} failed")
        return 1 if failed else 0
    failed = counts["FAIL"] + len(errors)
    if counts["KNOWN-FAIL"] or counts["XPASS"]:
        print(f"known failing: {counts['KNOWN-FAIL']}, known but passing (XPASS): {counts['XPASS']}")
    print(f"{counts['PASS'] + counts['XPASS']} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    finally:
        for pid in list(LIVE):
            stop_group(pid)
