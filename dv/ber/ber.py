#!/usr/bin/env python3
"""BER against the floating-point model, and long slip runs, on the mrd_top testbench."""
import argparse
import hashlib
import json
import math
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from scipy.special import erfc

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))
import mrd_float_model  # noqa: E402

TARGET_BER = 1e-3
GAP_TARGET_DB = 0.2
# The model may lose at most this much against coherent detection on AWGN
MODEL_PENALTY_MAX_DB = 1.0
FORMATS = {0: "QPSK", 1: "16QAM"}
SNR_STEP = 0.4
MAX_EXTRA_POINTS = 6
BUILD_FREE_GB = 8
# Slip target: no slip over 2^22 symbols per polarization at any |dfTs| up to 1e-3, at the SNR
# of BER 1e-3
SLIP_SNR = {0: 9.95, 1: 16.88}
SLIP_OFFSETS = (2.5e-4, -2.5e-4, 5e-4, -5e-4, 6.5e-4, -6.5e-4, 8e-4, -8e-4, 1e-3, -1e-3,
                6.66e-4, -6.68e-4, -7.15e-4, -8.45e-4)
# Estimator during the drifting slip run: 1,024 points every 100 us, enabled as the run starts
FEST_SLIP = 0x0064_0012
# Offset drift per symbol (0.28 MHz per us at 53.125 GBd). It runs toward zero, so |dfTs| stays
# within the 1e-3 of the slip target before the first estimate lands.
DRIFT_SLIP = 1e-10


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def awgn_ber(qam16, snr_db):
    snr = 10.0 ** (snr_db / 10.0)
    if not qam16:
        return q_function(math.sqrt(snr))
    sigma = math.sqrt(10.0 / (2.0 * snr))
    return 0.25 * (3.0 * q_function(1.0 / sigma) + 2.0 * q_function(3.0 / sigma) - q_function(5.0 / sigma))


def awgn_snr_at(qam16, ber):
    low, high = 0.0, 30.0
    for _ in range(60):
        mid = (low + high) / 2
        if awgn_ber(qam16, mid) > ber:
            low = mid
        else:
            high = mid
    return (low + high) / 2


# ---------------------------------------------------------------- build

def expand_filelist(path):
    files = []
    words = re.sub(r"//.*", "", (ROOT / path).read_text()).split()
    i = 0
    while i < len(words):
        if words[i] in ("-f", "-F"):
            files += expand_filelist(words[i + 1])
            i += 2
            continue
        if not words[i].startswith(("-", "+")):
            files.append(words[i])
        i += 1
    return files


def free_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1024 / 1024
    raise RuntimeError("no MemAvailable in /proc/meminfo")


def build_command(parallel, obj_dir, jobs):
    return ["verilator", "--binary", "--timing", "--assert", "-Wall", "-j", str(jobs), "--x-assign", "unique",
            "--x-initial", "unique", "-Mdir", str(obj_dir), "-o", "sim", "--top-module", "tb_mrd_ber",
            f"-GPARALLEL={parallel}", "rtl/lint_waivers.vlt", "-f", "dv/ber/tb_ber.f"]


def source_digest(parallel):
    """A build is reused while its sources hash the same, whatever their file times."""
    digest = hashlib.sha256(f"PARALLEL={parallel}".encode())
    for name in ["rtl/lint_waivers.vlt"] + expand_filelist("dv/ber/tb_ber.f"):
        digest.update(name.encode() + (ROOT / name).read_bytes())
    return digest.hexdigest()


def build(parallel, build_dir, jobs):
    obj_dir = build_dir / f"p{parallel}"
    sim = obj_dir / "sim"
    cmd = build_command(parallel, obj_dir, jobs)
    digest = source_digest(parallel)
    stamp = obj_dir / "sources.sha256"
    if sim.exists() and stamp.exists() and stamp.read_text() == digest:
        return sim
    if parallel >= 64 and free_gb() < BUILD_FREE_GB:
        raise RuntimeError(f"only {free_gb():.1f} GB free, the build at {parallel} needs {BUILD_FREE_GB}")
    log = build_dir / f"build_p{parallel}.log"
    print(f"building the testbench at {parallel} ({log})", flush=True)
    start = time.time()
    with open(log, "w") as out:
        rc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
    if rc != 0 or not sim.exists():
        raise RuntimeError(f"build at {parallel} failed, see {log}")
    stamp.write_text(digest)
    print(f"built in {time.time() - start:.0f} s", flush=True)
    return sim


# ---------------------------------------------------------------- runs

def simulate(sim, log, plusargs, timeout=0):
    start = time.time()
    with open(log, "w") as out:
        try:
            rc = subprocess.run([str(sim)] + plusargs, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, timeout=timeout or None).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nTEST FAILED: timed out after {timeout:.0f} s\n")
            rc = -1
    text = Path(log).read_text()
    found = re.search(r"^RESULT (.*)$", text, re.M)
    result = {"rc": rc, "seconds": time.time() - start, "log": str(log)}
    if found:
        for item in found.group(1).split():
            key, value = item.split("=")
            result[key] = float(value) if "." in value or "e" in value else int(value)
    lines = text.splitlines()
    result["passed"] = rc == 0 and any(l.startswith("TEST PASSED") for l in lines) \
        and not any(l.startswith("TEST FAILED") for l in lines) and found is not None
    failed = [l for l in lines if l.startswith("TEST FAILED")]
    result["failure"] = failed[0] if failed else ("" if result["passed"] else f"exit {rc}, see {log}")
    return result


def ber_point(sim, run_dir, parallel, fmt, snr, seed, args):
    name = f"p{parallel}_f{fmt}_snr{snr:.2f}"
    dump = run_dir / f"{name}.hex"
    plusargs = ["+MODE=ber", f"+FORMAT={fmt}", f"+SNR={snr}", f"+SEED={seed}", f"+SYMBOLS={args.symbols}",
                f"+DFTS={args.dfts}", f"+LW={args.lw}", f"+DUMP={dump}"]
    rtl = simulate(sim, run_dir / f"{name}.log", plusargs)
    point = {"snr": snr, "seed": seed, "rtl": rtl}
    if rtl["passed"]:
        start = time.time()
        model = mrd_float_model.run(str(dump), parallel, rtl["count_first"], rtl["count_last"])
        model["seconds"] = time.time() - start
        point["model"] = model
    if not args.keep_dumps and dump.exists():
        dump.unlink()
    return point


def snr_at_target(points, key):
    """SNR where log10(BER) crosses the target, linear between the two bracketing points."""
    curve = sorted((p["snr"], p[key]) for p in points if p.get(key) is not None)
    goal = math.log10(TARGET_BER)
    for (s0, b0), (s1, b1) in zip(curve, curve[1:]):
        if b0 >= TARGET_BER >= b1 and b0 > 0 and b1 > 0:
            l0, l1 = math.log10(b0), math.log10(b1)
            return s0 if l0 == l1 else s0 + (goal - l0) * (s1 - s0) / (l1 - l0)
    return None


def ber_of(point, key):
    side = point.get(key)
    if side is None or not side.get("bits"):
        return None
    return side["errors"] / side["bits"]


def measure_format(sim, run_dir, parallel, fmt, args, pool):
    qam16 = fmt == 1
    centre = round(awgn_snr_at(qam16, TARGET_BER) / SNR_STEP) * SNR_STEP
    snrs = [round(centre + SNR_STEP * i, 2) for i in (-1, 0, 1, 2)]
    points = []
    seed = args.seed + 100 * fmt
    extra = 0
    while True:
        jobs = [pool.submit(ber_point, sim, run_dir, parallel, fmt, s, seed + i + len(points), args)
                for i, s in enumerate(snrs)]
        points += [j.result() for j in jobs]
        for p in points:
            p["rtl_ber"] = ber_of(p, "rtl")
            p["model_ber"] = ber_of(p, "model")
        if any(not p["rtl"]["passed"] for p in points):
            break
        done = sorted(points, key=lambda p: p["snr"])
        worst = max(done[-1]["rtl_ber"], done[-1]["model_ber"])
        best = min(done[0]["rtl_ber"], done[0]["model_ber"])
        if extra >= MAX_EXTRA_POINTS or (worst < TARGET_BER and best > TARGET_BER):
            break
        # Two more points on each side that has not crossed the target yet
        snrs = []
        if worst >= TARGET_BER:
            snrs += [round(done[-1]["snr"] + SNR_STEP * i, 2) for i in (1, 2)]
        if best <= TARGET_BER:
            snrs += [round(done[0]["snr"] - SNR_STEP * i, 2) for i in (1, 2)]
        extra += len(snrs)
    return sorted(points, key=lambda p: p["snr"])


def report_ber(parallel, fmt, points):
    qam16 = fmt == 1
    failures = []
    print(f"\n{FORMATS[fmt]} at PARALLEL {parallel}")
    print(f"{'SNR dB':>7} {'AWGN':>10} {'model':>10} {'RTL':>10} {'bits':>9} {'RTL s':>6} "
          f"{'model s':>7} {'slips m/RTL':>11}")
    for p in points:
        rtl = p["rtl"]
        if not rtl["passed"]:
            failures.append(f"{FORMATS[fmt]} SNR {p['snr']}: RTL run failed: {rtl['failure']}")
            print(f"{p['snr']:7.2f} RTL run failed: {rtl['failure']}")
            continue
        model = p["model"]
        awgn = awgn_ber(qam16, p["snr"])
        print(f"{p['snr']:7.2f} {awgn:10.3e} {p['model_ber']:10.3e} {p['rtl_ber']:10.3e} {rtl['bits']:9d} "
              f"{rtl['seconds']:6.0f} {model['seconds']:7.1f} {model['slips']:5d}/{rtl['onsets']:<5d}")
        if model["bits"] != rtl["bits"]:
            failures.append(f"{FORMATS[fmt]} SNR {p['snr']}: model compared {model['bits']} bits, "
                            f"the FEC checker {rtl['bits']}")
        # AWGN bound on the model, with four standard deviations of counting noise
        bits = model["bits"]
        upper = awgn_ber(qam16, p["snr"] - MODEL_PENALTY_MAX_DB)
        upper += 4 * math.sqrt(upper / bits)
        lower = 0.9 * awgn - 4 * math.sqrt(awgn / bits)
        if not lower <= p["model_ber"] <= upper:
            failures.append(f"{FORMATS[fmt]} SNR {p['snr']}: model BER {p['model_ber']:.3e} "
                            f"outside the AWGN bounds [{lower:.3e}, {upper:.3e}]")
    theory = awgn_snr_at(qam16, TARGET_BER)
    model_snr = snr_at_target(points, "model_ber")
    rtl_snr = snr_at_target(points, "rtl_ber")
    summary = {"parallel": parallel, "format": FORMATS[fmt], "awgn_snr": theory, "model_snr": model_snr,
               "rtl_snr": rtl_snr, "gap_db": None, "points": points}
    if model_snr is None or rtl_snr is None:
        failures.append(f"{FORMATS[fmt]}: BER {TARGET_BER} not bracketed (model {model_snr}, RTL {rtl_snr})")
        print(f"BER {TARGET_BER:g} not bracketed by the points run")
    else:
        gap = rtl_snr - model_snr
        summary["gap_db"] = gap
        verdict = "met" if gap <= GAP_TARGET_DB else "MISSED"
        print(f"SNR at BER {TARGET_BER:g}: AWGN {theory:.2f} dB, model {model_snr:.2f} dB "
              f"({model_snr - theory:+.2f} dB), RTL {rtl_snr:.2f} dB")
        print(f"gap RTL - model {gap:+.2f} dB, target {GAP_TARGET_DB} dB: {verdict}")
        if gap > GAP_TARGET_DB:
            failures.append(f"{FORMATS[fmt]} at {parallel}: RTL {gap:.2f} dB from the model, "
                            f"target {GAP_TARGET_DB} dB")
    return summary, failures


def slip_run(sim, run_dir, parallel, fmt, snr, dfts, seed, args):
    name = f"slip_p{parallel}_f{fmt}_dfts{dfts:+.3e}"
    plusargs = ["+MODE=slip", f"+FORMAT={fmt}", f"+SNR={snr:.3f}", f"+SEED={seed}",
                f"+SYMBOLS={args.symbols}", f"+DFTS={dfts}", f"+LW={args.lw}"]
    if args.what == "slip-fest":
        name = f"slipfest_p{parallel}_f{fmt}_dfts{dfts:+.3e}"
        drift = -math.copysign(args.drift, dfts)
        plusargs += [f"+DRIFT={drift}", f"+FEST={args.fest:08x}"]
    return simulate(sim, run_dir / f"{name}.log", plusargs, args.timeout)


def slip_table(sim, run_dir, parallel, args, pool):
    """Runs every offset of every format, prints one row a run and returns the failures."""
    fest = args.what == "slip-fest"
    failures = []
    jobs = []
    for fmt in args.formats:
        for i, dfts in enumerate(args.offsets):
            seed = args.seed + 100 * fmt + i
            jobs.append((fmt, dfts, seed, pool.submit(slip_run, sim, run_dir, parallel, fmt, SLIP_SNR[fmt],
                                                      dfts, seed, args)))
    print(f"\nslips at PARALLEL {parallel}, LW {args.lw:g} Hz, {args.symbols} symbols a run"
          + (f", estimator FEST 0x{args.fest:08x}, drift {args.drift:g} per symbol" if fest else ""))
    print(f"{'dfTs':>10} {'format':>6} {'P':>4} {'SNR dB':>6} {'seed':>5} {'counted':>9} {'SLIPS X/Y':>9} "
          f"{'checker':>7} {'BER':>9} {'s':>6}  result"
          + (f" {'end dfTs':>9} {'updates':>7} {'worst':>9}" if fest else ""))
    rows = []
    for fmt, dfts, seed, job in jobs:
        r = job.result()
        head = f"{dfts:10.3e} {FORMATS[fmt]:>6} {parallel:4d} {SLIP_SNR[fmt]:6.2f} {seed:5d}"
        row = {"dfts": dfts, "format": FORMATS[fmt], "parallel": parallel, "snr": SLIP_SNR[fmt], "seed": seed,
               "seconds": r["seconds"], "log": r["log"], "completed": "bits" in r, "passed": r["passed"]}
        rows.append(row)
        if "bits" not in r:
            failures.append(f"{FORMATS[fmt]} at {parallel}, dfTs {dfts:.3e}: run did not complete: "
                            f"{r['failure']}")
            print(f"{head} {'-':>9} {'-':>9} {'-':>7} {'-':>9} {r['seconds']:6.0f}  INCOMPLETE {r['failure']}",
                  flush=True)
            continue
        for key in ("symbols", "slips_x", "slips_y", "onsets", "bits", "errors", "lol"):
            row[key] = r[key]
        ber = r["errors"] / r["bits"] if r["bits"] else float("nan")
        slips = f"{r['slips_x']}/{r['slips_y']}"
        verdict = "pass" if r["passed"] else "FAIL"
        print(f"{head} {r['symbols']:9d} {slips:>9} {r['onsets']:7d} {ber:9.3e} {r['seconds']:6.0f}  {verdict}"
              + (f" {r['dfts_end']:9.2e} {r['fest_updates']:7d} {r['fest_worst']:9.2e}" if fest else ""),
              flush=True)
        if not r["passed"]:
            failures.append(f"{FORMATS[fmt]} at {parallel}, dfTs {dfts:.3e}: {r['failure']}")

    # Slips per 2^22 symbols per polarization at each offset, beside the target of none
    print(f"\nslips per 2^22 symbols at PARALLEL {parallel} (target 0), SLIPS X+Y and checker rotations")
    for fmt in args.formats:
        cells = []
        for row in rows:
            if row["format"] != FORMATS[fmt]:
                continue
            if not row["completed"]:
                cells.append(f"{row['dfts']:+.3e} incomplete")
                continue
            scale = (1 << 22) / row["symbols"] if row["symbols"] else float("nan")
            slips = (row["slips_x"] + row["slips_y"]) * scale
            cells.append(f"{row['dfts']:+.3e} {slips:.1f}/{row['onsets'] * scale:.1f}")
        print(f"{FORMATS[fmt]:>6}: " + ", ".join(cells))
    name = "slipfest" if fest else "slip"
    (args.build_dir_path / f"{name}_p{parallel}.json").write_text(json.dumps(
        {"symbols": args.symbols, "lw": args.lw, "runs": rows}, indent=1))
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("what", choices=("ber", "slip", "slip-fest"))
    parser.add_argument("--parallel", type=int, nargs="+", default=[16])
    parser.add_argument("--formats", type=int, nargs="+", default=[0, 1])
    parser.add_argument("--symbols", type=int)
    parser.add_argument("--dfts", type=float, default=0.0, help="offset of the BER runs")
    parser.add_argument("--offsets", type=lambda text: [float(v) for v in text.replace(",", " ").split()],
                        help="offsets of the slip runs, one argument (--offsets=\"-7e-4 8e-4\"); "
                        "default the slip target's sweep, or +-1e-3 for slip-fest")
    parser.add_argument("--timeout", type=float, default=0,
                        help="wall-clock limit of one slip run in seconds, 0 for none")
    parser.add_argument("--lw", type=float, default=0.5e6)
    parser.add_argument("--drift", type=float, default=DRIFT_SLIP,
                        help="offset change per symbol in slip-fest, toward zero")
    parser.add_argument("--fest", type=lambda text: int(text, 0), default=FEST_SLIP,
                        help="FEST register value for slip-fest")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-dir", default="build/ber")
    parser.add_argument("--keep-dumps", action="store_true")
    args = parser.parse_args()
    if args.symbols is None:
        args.symbols = 1 << 20 if args.what == "ber" else 1 << 22
    if args.offsets is None:
        args.offsets = (1e-3, -1e-3) if args.what == "slip-fest" else SLIP_OFFSETS
    bad = [d for d in args.offsets if d == 0 or abs(d) > 1e-3]
    if args.what != "ber" and not args.offsets:
        parser.error("no offset to run")
    if args.what != "ber" and bad:
        parser.error(f"offsets outside the slip target's range (0, 1e-3] in magnitude: {bad}")

    build_dir = ROOT / args.build_dir
    args.build_dir_path = build_dir
    build_dir.mkdir(parents=True, exist_ok=True)
    failures = []
    start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for parallel in args.parallel:
            try:
                sim = build(parallel, build_dir, args.jobs)
            except RuntimeError as error:
                failures.append(str(error))
                print(error)
                continue
            run_dir = build_dir / f"runs_p{parallel}"
            run_dir.mkdir(exist_ok=True)
            if args.what == "ber":
                summaries = []
                for fmt in args.formats:
                    points = measure_format(sim, run_dir, parallel, fmt, args, pool)
                    summary, fails = report_ber(parallel, fmt, points)
                    summaries.append(summary)
                    failures += fails
                results = {"symbols": args.symbols, "dfts": args.dfts, "lw": args.lw, "formats": summaries}
                (build_dir / f"ber_p{parallel}.json").write_text(json.dumps(results, indent=1))
            else:
                failures += slip_table(sim, run_dir, parallel, args, pool)
    print(f"\n{args.what}: {time.time() - start:.0f} s")
    for f in failures:
        print(f"FAILED: {f}")
    print(f"{args.what}: {'FAILED' if failures else 'all targets met'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
