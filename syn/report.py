#!/usr/bin/env python3
"""Summary of `make synth`: cells, area, worst slack and runtime per unit.

  syn/report.py --build build/syn UNIT...

Reads what synth-one left in build/syn/<unit> and writes build/syn/summary.md.
mrd_eq is reported with its mrd_eq_mac slice counted 2*PARALLEL times.
"""
import argparse
import re
import sys
from pathlib import Path

PERIOD_PS = 2409.0


def only(paths, what):
    paths = list(paths)
    if len(paths) != 1:
        raise FileNotFoundError(f"{what}: expected one match, found {len(paths)}")
    return paths[0]


def module_stats(stat_text):
    """Local cells, area and sequential area per module from synth_stat.txt."""
    stats, cur = {}, None
    for line in stat_text.splitlines():
        m = re.match(r"=== (.+) ===", line)
        if m:
            cur = None if " " in m.group(1) else m.group(1)
            continue
        if cur is None:
            continue
        m = re.match(r"\s+(\d+)\s+\S+\s+cells$", line)
        if m:
            stats.setdefault(cur, {})["cells"] = int(m.group(1))
        m = re.match(r"\s+Chip area for module '\\?(\S+)': ([\d.]+)", line)
        if m:
            stats.setdefault(cur, {})["area"] = float(m.group(2))
    return stats


def first_path(report):
    """Start, end, slack and the logic of the first path of an OpenSTA report."""
    text = report.read_text() if report.exists() else ""
    m_start = re.search(r"Startpoint: (\S+)", text)
    if not m_start:
        return None
    block = text[m_start.start():]
    block = block[:block.find("slack") + 20]
    end = re.search(r"Endpoint: (\S+)", block).group(1)
    slack = float(re.search(r"(-?[\d.]+)\s+slack", block).group(1))
    arrival = block.split("data arrival time")[0]
    cells = re.findall(r"\s(\S+)/\S+ \((\w+?)_ASAP7_75t_R\)", arrival)
    logic = [(inst, kind) for inst, kind in cells if not kind.startswith(("DFF", "DHL", "DLL"))]
    scopes = []
    for inst, _ in logic:
        scope = inst.rsplit("/", 1)[0] if "/" in inst else "(top)"
        if scope not in scopes:
            scopes.append(scope)
    return {"start": m_start.group(1), "end": end, "slack": slack,
            "depth": len(logic), "scopes": scopes}


def runtime(log):
    text = log.read_text() if log.exists() else ""
    secs, peak = 0.0, 0
    for m in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*?Peak memory: (\d+)KB", text):
        h, mi, s, kb = m.groups()
        secs += int(h or 0) * 3600 + int(mi) * 60 + float(s)
        peak = max(peak, int(kb))
    runs = re.findall(r"sta: ([\d.]+) s, (\d+) KB peak", text)
    sta_secs, sta_kb = (float(runs[-1][0]), int(runs[-1][1])) if runs else (None, None)
    return secs, peak, sta_secs, sta_kb


def unit_data(build, unit):
    udir = build / unit
    rep = only(udir.glob("reports/asap7/*/base"), f"{unit} reports")
    stats = module_stats((rep / "synth_stat.txt").read_text())
    counts = {}
    for line in (rep / "synth_modules.tsv").read_text().splitlines()[1:]:
        name, inst, first = line.split("\t")
        counts[name] = (int(inst), first)
    slacks = {}
    for line in (rep / "sta_modules.tsv").read_text().splitlines()[1:]:
        name, s_all, s_reg = line.split("\t")
        slacks[name] = (s_all, s_reg)
    modules = []
    for name, (inst, first) in counts.items():
        st = stats.get(name, {})
        modules.append({"name": name, "inst": inst, "first": first,
                        "cells": st.get("cells", 0), "area": st.get("area", 0.0),
                        "slack": slacks.get(name, ("n/a", "n/a"))})
    cells = sum(m["cells"] * m["inst"] for m in modules)
    area = sum(m["area"] * m["inst"] for m in modules)
    path = first_path(rep / f"sta_{unit}.txt")
    secs, peak, sta_secs, sta_kb = runtime(udir / "synth.log")
    params = rep.parent.name[len(unit) + 1:]
    return {"unit": unit, "params": params, "modules": modules, "cells": cells, "area": area,
            "path": path, "secs": secs, "peak_mb": peak / 1024, "sta_secs": sta_secs,
            "sta_mb": (sta_kb or 0) / 1024}


def fmt_slack(path):
    return "n/a" if path is None else f"{path['slack']:.0f}"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", type=Path, required=True)
    ap.add_argument("units", nargs="+")
    args = ap.parse_args()

    data, missing = {}, []
    for unit in args.units:
        try:
            data[unit] = unit_data(args.build, unit)
        except (FileNotFoundError, ValueError) as err:
            missing.append(f"{unit}: {err}")

    # The equalizer is its glue plus 2*PARALLEL one-slot MAC slices
    if "mrd_eq" in data and "mrd_eq_mac" in data:
        eq, mac = data["mrd_eq"], data["mrd_eq_mac"]
        parallel = int(eq["params"].split("_")[-1])
        copies = 2 * parallel
        eq["cells"] += copies * mac["cells"]
        eq["area"] += copies * mac["area"]
        eq["note"] = f"includes {copies} x mrd_eq_mac slice"
        if mac["path"] and (eq["path"] is None or mac["path"]["slack"] < eq["path"]["slack"]):
            eq["path"] = dict(mac["path"], start="mrd_eq_mac/" + mac["path"]["start"],
                              end="mrd_eq_mac/" + mac["path"]["end"])

    out = ["# make synth: ASAP7, slow corner (SS), 2409 ps, before placement", ""]
    out += ["| Unit | Parameters | Cells | Area (um2) | Worst slack (ps) | Worst path | "
            "Logic cells | Synthesis | STA |",
            "|---|---|---:|---:|---:|---|---:|---:|---:|"]
    total_cells = total_area = 0
    for unit in args.units:
        if unit not in data:
            continue
        d = data[unit]
        p = d["path"]
        if unit != "mrd_eq_mac":
            total_cells += d["cells"]
            total_area += d["area"]
        where = "n/a" if p is None else f"{p['start']} -> {p['end']}"
        note = f" ({d['note']})" if "note" in d else ""
        sta = "n/a" if d["sta_secs"] is None else f"{d['sta_secs']:.0f} s, {d['sta_mb']:.0f} MB"
        out.append(f"| {unit}{note} | {d['params']} | {d['cells']:,} | {d['area']:,.0f} | "
                   f"{fmt_slack(p)} | {where} | {'' if p is None else p['depth']} | "
                   f"{d['secs']:.0f} s, {d['peak_mb']:.0f} MB | {sta} |")
    out += ["", f"Sum of the units above (mrd_eq with its slices): {total_cells:,} cells, "
            f"{total_area:,.0f} um2.", ""]

    out += ["## Unique modules", "",
            "| Unit | Module | Instances | Cells each | Area each (um2) | Slack (ps) | "
            "Slack reg to reg (ps) | First instance |",
            "|---|---|---:|---:|---:|---:|---:|---|"]
    for unit in args.units:
        if unit not in data:
            continue
        for m in data[unit]["modules"]:
            s_all, s_reg = m["slack"]
            out.append(f"| {unit} | {m['name']} | {m['inst']} | {m['cells']:,} | {m['area']:,.1f} | "
                       f"{s_all} | {s_reg} | {m['first']} |")
    out += ["", "## Worst paths", ""]
    for unit in args.units:
        p = data.get(unit, {}).get("path")
        if p:
            out.append(f"- {unit}: slack {p['slack']:.0f} ps, {p['depth']} logic cells through "
                       f"{', '.join(p['scopes']) or '(top)'}; {p['start']} -> {p['end']}")
    if missing:
        out += ["", "## Missing", ""] + [f"- {m}" for m in missing]
    text = "\n".join(out) + "\n"
    (args.build / "summary.md").write_text(text)
    print(text, end="")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
