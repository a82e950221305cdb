#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ from Verilator coverage files.

Merges every <dat-dir>/*.dat with verilator_coverage, then counts, per RTL file,
the source lines inside executed blocks, the branch arms taken, and the hits of
each cover property.  A point of every instance of a module counts once: it is
covered when any instance hit it.  Waived points (waiver file, one
'path[:line[-line]]  reason' a line) leave the count; a waiver without a reason,
or one that matches nothing, is an error.  Fails when line or branch coverage is
under --min percent, when a cover point was never hit, none was read or one of the
sources is in no build, or when nothing was read.
"""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path


def read_points(path):
    points = []
    for raw in Path(path).read_text(errors="replace").splitlines():
        m = re.match(r"C '(.*)' (\d+)$", raw)
        if not m:
            continue
        fields = dict(part.split("\x02", 1) for part in m.group(1).split("\x01")[1:] if "\x02" in part)
        fields["count"] = int(m.group(2))
        points.append(fields)
    return points


def line_span(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_waivers(path):
    waivers, errors = [], []
    if not path:
        return waivers, errors
    for num, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        where, _, reason = text.partition(" ")
        if not reason.strip():
            errors.append(f"{path}:{num}: waiver without a reason")
            continue
        file, _, span = where.partition(":")
        low, _, high = span.partition("-")
        waivers.append({"file": file, "low": int(low) if low else 0,
                        "high": int(high or low) if low else 1 << 30, "used": 0, "where": f"{path}:{num}"})
    return waivers, errors


def unit_of(file):
    parts = file.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 else file


def waived(waivers, file, line):
    for w in waivers:
        if w["file"] == file and w["low"] <= line <= w["high"]:
            w["used"] += 1
            return True
    return False


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("--dat-dir", required=True)
    ap.add_argument("--waivers", default="")
    ap.add_argument("--min", type=float, default=90.0)
    ap.add_argument("--prefix", default="rtl/", help="files counted")
    ap.add_argument("--skip", default="rtl/gen/", help="files left out (generated constant tables)")
    args = ap.parse_args()

    dats = sorted(Path(args.dat_dir).glob("*.dat"))
    if not dats:
        print(f"coverage: no coverage files in {args.dat_dir}")
        print("0 passed, 1 failed")
        return 1
    merged = Path(args.dat_dir).parent / "merged.dat"
    proc = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in dats],
                          capture_output=True, text=True)
    if proc.returncode != 0 or not merged.exists():
        print(f"coverage: verilator_coverage failed: {proc.stderr.strip()[:400]}")
        print("0 passed, 1 failed")
        return 1

    waivers, errors = read_waivers(args.waivers)
    lines = defaultdict(dict)     # file -> line -> hit
    branches = defaultdict(dict)  # file -> (line, column, arm) -> hit
    covers = {}                   # (file, line, name) -> hits
    for p in read_points(merged):
        file = p.get("f", "")
        kind = p.get("t", "")
        first = int(p.get("l", "0") or 0)
        if kind == "user" and (file.startswith(args.prefix) or file.startswith("dv/")):
            if waived(waivers, file, first):
                continue
            key = (file, first, p.get("o", ""))
            covers[key] = covers.get(key, 0) + p["count"]
            continue
        if not file.startswith(args.prefix) or file.startswith(args.skip):
            continue
        if kind == "line":
            for line in line_span(p.get("S"), first):
                if not waived(waivers, file, line):
                    lines[file][line] = lines[file].get(line, False) or p["count"] > 0
        elif kind == "branch":
            if not waived(waivers, file, first):
                key = (first, p.get("n", ""), p.get("o", ""))
                branches[file][key] = branches[file].get(key, False) or p["count"] > 0

    # A cover property of the sources that no build elaborated cannot be hit
    unbuilt = []
    seen = {(file, line) for file, line, _ in covers}
    for path in sorted(Path(".").glob(args.prefix + "**/*.sv")):
        file = path.as_posix()
        if file.startswith(args.skip):
            continue
        for num, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if re.search(r"\bcover\s+property\b", text.split("//", 1)[0]) and \
                    (file, num) not in seen and not waived(waivers, file, num):
                unbuilt.append((file, num))

    for w in waivers:
        if w["used"] == 0:
            errors.append(f"{w['where']}: waiver matches no coverage point")

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    def share(hit, total):
        return f"{hit:5d}/{total:<5d}{pct(hit, total):3.0f}%" if total else f"{'-':>14s}"

    print(f"{'file':44s} {'lines':>13s} {'branches':>13s}")
    total = {"lh": 0, "lt": 0, "bh": 0, "bt": 0}
    for file in sorted(set(lines) | set(branches)):
        lh, lt = sum(lines[file].values()), len(lines[file])
        bh, bt = sum(branches[file].values()), len(branches[file])
        total["lh"] += lh
        total["lt"] += lt
        total["bh"] += bh
        total["bt"] += bt
        print(f"{file:44s} {lh:5d}/{lt:<5d}{pct(lh, lt):3.0f}% {bh:5d}/{bt:<5d}{pct(bh, bt):3.0f}%")
    line_pct, branch_pct = pct(total["lh"], total["lt"]), pct(total["bh"], total["bt"])
    print(f"{'total':44s} {total['lh']:5d}/{total['lt']:<5d}{line_pct:3.0f}% "
          f"{total['bh']:5d}/{total['bt']:<5d}{branch_pct:3.0f}%")

    # Per unit directory, with the cover points of its RTL and of its testbench
    units = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    for file in set(lines) | set(branches):
        row = units[unit_of(file)]
        row[0] += sum(lines[file].values())
        row[1] += len(lines[file])
        row[2] += sum(branches[file].values())
        row[3] += len(branches[file])
    for (file, _, _), hits in covers.items():
        row = units[unit_of(file)]
        row[4] += hits > 0
        row[5] += 1
    print()
    print(f"{'unit':20s} {'lines':>13s} {'branches':>13s} {'cover points':>13s}")
    for unit in sorted(units):
        lh, lt, bh, bt, ch, ct = units[unit]
        low = " under" if (lt and pct(lh, lt) < args.min) or (bt and pct(bh, bt) < args.min) else ""
        print(f"{unit:20s} {share(lh, lt)} {share(bh, bt)} {share(ch, ct)}{low}")
    print()
    missed_covers = [k for k, v in covers.items() if v == 0]
    print(f"cover points: {len(covers) - len(missed_covers)} of {len(covers)} hit, "
          f"{len(unbuilt)} in no build")
    for file, line, name in sorted(missed_covers):
        print(f"  never hit: {file}:{line} {name}")
    for file, line in unbuilt:
        print(f"  in no build: {file}:{line}")
    for e in errors:
        print(f"coverage: {e}")

    checks = [("line coverage", total["lt"] > 0 and line_pct >= args.min),
              ("branch coverage", total["bt"] > 0 and branch_pct >= args.min),
              ("cover points", bool(covers) and not missed_covers and not unbuilt),
              ("waivers", not errors)]
    for name, ok in checks:
        print(f"{'PASS' if ok else 'FAIL'} {name}" + ("" if ok or name in ("cover points", "waivers")
                                                   else f" under {args.min:.0f}%"))
    passed = sum(ok for _, ok in checks)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
