#!/usr/bin/env python3
"""Summaries of `make synth` and `make pnr`, one table row per unit.

  syn/report.py --build build/syn UNIT...
  syn/report.py --pnr build/syn --sta build/pnr-summary UNIT...

The first reads what synth-one left in build/syn/<unit> and writes
build/syn/summary.md. UNIT=SLICE+... names a unit synthesized without the
modules SLICE, each run on its own (SLICE may be MODULE@NAME=V,NAME=V), and
counts each slice as often as the unit's synth_boxes.tsv instantiates it with
matching parameters (mrd_eq=mrd_eq_mac).  The second reads the flow's reports and logs of each
layout and the corner timing of syn/pnr_sta.tcl, and writes summary.md beside
the latter.  Either fails when a report, a section or a figure is missing,
and on a violation: negative setup slack of a run before placement (hold is
left to the layout), or after layout negative setup or hold slack at either
corner, a router DRC or an unrouted net.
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


def text_of(path):
    if not path.exists():
        raise FileNotFoundError(f"no {path}")
    return path.read_text()


def module_stats(stat_text):
    """Local cells and area per module from synth_stat.txt."""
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


def synth_worst_path(report):
    """Start, end, slack and the logic of the worst path of an OpenSTA report.

    The report lists its paths group by group (core_clock, then io_clock for
    the ports), so the first path is not always the worst.
    """
    text = text_of(report)
    starts = list(re.finditer(r"^Startpoint: (\S+)", text, re.M))
    if not starts:
        raise ValueError(f"no path in {report}")
    paths = []
    for i, m_start in enumerate(starts):
        block = text[m_start.start():starts[i + 1].start() if i + 1 < len(starts) else len(text)]
        m_slack = re.search(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block)
        m_end = re.search(r"Endpoint: (\S+)", block)
        if not m_slack or not m_end:
            raise ValueError(f"{report}: path from {m_start.group(1)} without endpoint or slack")
        paths.append((float(m_slack.group(1)), m_start, m_end.group(1), block[:m_slack.end()]))
    slack, m_start, end, block = min(paths, key=lambda path: path[0])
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
    text = text_of(log)
    secs, peak = 0.0, 0
    runs = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*?Peak memory: (\d+)KB", text)
    if not runs:
        raise ValueError(f"no Yosys run time in {log}")
    for h, mi, s, kb in runs:
        secs += int(h or 0) * 3600 + int(mi) * 60 + float(s)
        peak = max(peak, int(kb))
    sta = re.findall(r"sta: ([\d.]+) s, (\d+) KB peak", text)
    if not sta:
        raise ValueError(f"no OpenSTA run time in {log}")
    return secs, peak, float(sta[-1][0]), int(sta[-1][1])


def table(path, columns):
    """Rows of a tab-separated report with its header checked."""
    lines = text_of(path).splitlines()
    if not lines or lines[0].split("\t") != columns:
        raise ValueError(f"{path} does not start with the header {' '.join(columns)}")
    rows = []
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != len(columns):
            raise ValueError(f"{path}: unparsed line '{line}'")
        rows.append(fields)
    return rows


def run_parts(run):
    """Module, parameters and directory name of a run, MODULE or MODULE@NAME=V,NAME=V."""
    module, _, given = run.partition("@")
    params = {}
    for pair in filter(None, given.split(",")):
        name, _, value = pair.partition("=")
        params[name] = value
    folder = module + "".join(f"_{n}_{v}" for n, v in params.items()) if given else module
    return module, params, folder


def unit_data(build, run):
    unit, given, folder = run_parts(run)
    udir = build / folder
    rep = only(udir.glob("reports/asap7/*/base"), f"{unit} reports")
    stats = module_stats(text_of(rep / "synth_stat.txt"))
    counts = {name: (int(inst), first) for name, inst, first in
              table(rep / "synth_modules.tsv", ["module", "instances", "first_instance"])}
    slacks = {name: (s_all, s_reg) for name, s_all, s_reg in
              table(rep / "sta_modules.tsv", ["module", "slack_all", "slack_reg2reg"])}
    boxes = table(rep / "synth_boxes.tsv", ["module", "instances", "parameters"])
    boxed = {name for name, _, _ in boxes}

    # Modules left out of synthesis have no cells here, every other one must
    modules = []
    for name, (inst, first) in counts.items():
        st = stats.get(name, {})
        if name in boxed:
            if name in slacks and slacks[name] != ("left out", "left out"):
                raise ValueError(f"{unit}: black box {name} was timed")
            modules.append({"name": name, "inst": inst, "first": first, "cells": 0, "area": 0.0,
                            "slack": ("left out", "left out"), "box": True})
            continue
        if "cells" not in st or "area" not in st:
            raise ValueError(f"{unit}: no cells or area of {name} in synth_stat.txt")
        if name not in slacks:
            raise ValueError(f"{unit}: no timing of {name} in sta_modules.tsv")
        modules.append({"name": name, "inst": inst, "first": first, "cells": st["cells"],
                        "area": st["area"], "slack": slacks[name], "box": False})
    cells = sum(m["cells"] * m["inst"] for m in modules)
    area = sum(m["area"] * m["inst"] for m in modules)
    path = synth_worst_path(rep / f"sta_{unit}.txt")
    secs, peak, sta_secs, sta_kb = runtime(udir / "synth.log")
    params = rep.parent.name[len(unit) + 1:]
    words = params.split("_") if params else []
    if given:
        own = given
    elif len(words) % 2 == 0:
        own = dict(zip(words[::2], words[1::2]))
    else:
        raise ValueError(f"cannot read the parameters of {rep.parent.name}")
    return {"unit": unit, "run": run, "own": own, "params": params or "none", "modules": modules, "boxes": boxes,
            "cells": cells, "area": area, "path": path, "secs": secs, "peak_mb": peak / 1024,
            "sta_secs": sta_secs, "sta_mb": sta_kb / 1024}


def matches(params, piece):
    """Slices of a piece that one left-out instance stands for, or 0.

    Every parameter of the slice run must be on the instance with the same
    value, except PARALLEL: an instance at PARALLEL P stands for P/p slices of
    PARALLEL p.  Other instance parameters are localparams of the box and are
    not compared.
    """
    given = dict(p.split("=", 1) for p in params.split()) if params != "-" else {}
    scale = 1
    for name, value in piece["own"].items():
        if name not in given:
            raise ValueError(f"{piece['unit']} instance without {name}")
        if name == "PARALLEL":
            if int(given[name]) % int(value):
                raise ValueError(f"PARALLEL {given[name]} is no multiple of {value}")
            scale = int(given[name]) // int(value)
        elif given[name] != value:
            return 0
    return scale


def slice_copies(glue, pieces):
    """Copies of each slice run in a glue; every left-out instance must match exactly one."""
    copies = {piece["run"]: 0 for piece in pieces}
    for module, inst, params in glue["boxes"]:
        if module.startswith("fake"):
            continue
        hits = [(piece, matches(params, piece)) for piece in pieces if piece["unit"] == module]
        hits = [(piece, scale) for piece, scale in hits if scale]
        if len(hits) != 1:
            raise ValueError(f"{inst} x {module} ({params}) matched by {len(hits)} slice runs")
        copies[hits[0][0]["run"]] += int(inst) * hits[0][1]
    for run, count in copies.items():
        if not count:
            raise ValueError(f"no instance of {run}")
    return copies


def trouble(missing, failed):
    out = []
    if failed:
        out += ["", "## Violations", ""] + [f"- {f}" for f in failed]
    if missing:
        out += ["", "## Missing", ""] + [f"- {m}" for m in missing]
    return out


def fmt_slack(path):
    return f"{path['slack']:.0f}"


def synth_main(args):
    # RUN or RUN=SLICE+SLICE: a run synthesized without its slices, which are
    # runs of their own and may have slices in turn
    plan = {}
    for word in args.units:
        head, sep, rest = word.partition("=")
        if sep and "@" not in head:
            plan[head] = [s for s in rest.split("+") if s]
        else:
            plan[word] = []
    runs = list(plan)
    for pieces in plan.values():
        runs += [p for p in pieces if p not in runs]

    data, missing = {}, []
    for run in runs:
        try:
            data[run] = unit_data(args.build, run)
        except (FileNotFoundError, ValueError) as err:
            missing.append(f"{run}: {err}")

    # A glue with its slices, innermost first; its worst path is the worst of all
    done = set()

    def combine(unit):
        if unit in done:
            return
        done.add(unit)
        pieces = plan.get(unit, [])
        for piece in pieces:
            combine(piece)
        if unit not in data:
            return
        glue = data[unit]
        try:
            lost = [p for p in pieces if p not in data]
            if lost:
                raise ValueError(f"no figures of {', '.join(lost)}")
            copies = slice_copies(glue, [data[p] for p in pieces])
        except ValueError as err:
            missing.append(f"{unit}: {err}")
            del data[unit]
            return
        notes = []
        for piece in pieces:
            glue["cells"] += copies[piece] * data[piece]["cells"]
            glue["area"] += copies[piece] * data[piece]["area"]
            data[piece]["copies"] = copies[piece]
            notes.append(f"{copies[piece]} x {piece}")
        if pieces:
            glue["note"] = "glue and " + ", ".join(notes)
        glue["glue_path"] = glue["path"]
        for piece in pieces:
            p = data[piece]["path"]
            if p["slack"] < glue["path"]["slack"]:
                glue["path"] = dict(p, start=f"{piece}/{p['start']}", end=f"{piece}/{p['end']}")

    for run in runs:
        combine(run)

    slices = {piece for pieces in plan.values() for piece in pieces}
    out = ["# make synth: ASAP7, slow corner (SS), 2409 ps, before placement", ""]
    out += ["| Unit | Parameters | Cells | Area (um2) | Worst slack (ps) | Worst path | "
            "Logic cells | Synthesis | STA |",
            "|---|---|---:|---:|---:|---|---:|---:|---:|"]
    total_cells = total_area = 0
    for run in runs:
        if run not in data:
            continue
        d = data[run]
        p = d["path"]
        if run not in slices:
            total_cells += d["cells"]
            total_area += d["area"]
        name = f"{run} ({d['note']})" if "note" in d else \
            f"{run} (slice, counted {d['copies']} times)" if "copies" in d else run
        out.append(f"| {name} | {d['params']} | {d['cells']:,} | {d['area']:,.0f} | "
                   f"{fmt_slack(p)} | {p['start']} -> {p['end']} | {p['depth']} | "
                   f"{d['secs']:.0f} s, {d['peak_mb']:.0f} MB | {d['sta_secs']:.0f} s, {d['sta_mb']:.0f} MB |")
    out += ["", "Sum of the units above (glue with its slices, slices not again): "
            f"{total_cells:,} cells, {total_area:,.0f} um2.", ""]

    out += ["## Unique modules", "",
            "| Unit | Module | Instances | Cells each | Area each (um2) | Slack (ps) | "
            "Slack reg to reg (ps) | First instance |",
            "|---|---|---:|---:|---:|---:|---:|---|"]
    for run in runs:
        if run not in data:
            continue
        for m in data[run]["modules"]:
            s_all, s_reg = m["slack"]
            out.append(f"| {run} | {m['name']} | {m['inst']} | {m['cells']:,} | {m['area']:,.1f} | "
                       f"{s_all} | {s_reg} | {m['first']} |")
    out += ["", "## Worst paths", ""]
    for run in runs:
        if run not in data:
            continue
        d = data[run]
        p = d["glue_path"]
        label = f"{run} glue" if plan.get(run) else run
        out.append(f"- {label}: slack {p['slack']:.0f} ps, {p['depth']} logic cells through "
                   f"{', '.join(p['scopes']) or '(top)'}; {p['start']} -> {p['end']}")
    cut = [f"{unit} and {', '.join(pieces)}" for unit, pieces in plan.items() if pieces and unit in data]
    if cut:
        out += ["", "A path from a glue into one of its slices, or back, is timed in neither run "
                "as a whole. The slice run times it from or to its ports against the IO budget of "
                "syn/constraint.sdc, and the glue run leaves the nets at the box untimed. "
                "Cuts: " + "; ".join(cut) + "."]
    failed = [f"{run}: setup slack {d['path']['slack']:.1f} ps" for run, d in data.items()
              if d["path"]["slack"] < 0]
    text = "\n".join(out + trouble(missing, failed)) + "\n"
    (args.build / "summary.md").write_text(text)
    print(text, end="")
    return 1 if missing or failed or not data else 0


class Missing(Exception):
    pass


def need(pattern, text, what, last=False):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise Missing(f"no {what}")
    return found[-1] if last else found[0]


def read(path):
    if not path.exists():
        raise Missing(f"no {path}")
    return path.read_text(errors="replace")


def sections(report, stage):
    """Body of each section of an OpenROAD metrics report, by title without the stage."""
    parts = re.split(r"^={20,}\n(.*)\n-{20,}\n", report, flags=re.M)
    return {parts[i].strip().removeprefix(stage + " "): parts[i + 1] for i in range(1, len(parts) - 1, 2)}


def worst_path(body, what):
    """Worst slack and its corner over the paths of a report, one per path group."""
    paths = re.split(r"^Startpoint: ", body, flags=re.M)[1:]
    if not paths:
        raise Missing(f"no path in {what}")
    worst = []
    for path in paths:
        slack = float(need(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", path, f"slack in {what}"))
        worst.append((slack, need(r"^Corner: (\S+)", path, f"corner in {what}")))
    return min(worst)


def layout_data(build, sta_dir, unit):
    udir = build / unit
    runs = [p.parent.name for p in udir.glob("logs/asap7/*/base")]
    if len(runs) != 1:
        raise Missing(f"expected one run in {udir}/logs/asap7, found {len(runs)}")
    nick = runs[0]
    logs, rep, res = (udir / kind / "asap7" / nick / "base" for kind in ("logs", "reports", "results"))
    d = {"unit": unit, "params": nick[len(unit) + 1:]}
    if not (res / "6_final.odb").exists():
        saved = sorted(p.name for p in res.glob("[1-6]_*.odb"))
        raise Missing(f"no 6_final.odb, the last database is {saved[-1] if saved else 'none'}")

    modules = sum(1 for line in open(res / "1_2_yosys.v") if line.startswith("module "))
    d["synthesis"] = "flat" if modules == 1 else f"hierarchical, {modules} modules"
    d["core_util"] = float(need(r"IFP-0107\] Defining die area using utilization: ([\d.]+)%",
                                read(logs / "2_1_floorplan.log"), "core utilization in 2_1_floorplan.log"))
    d["density"] = float(need(r"GPL-0023\] Placement target density:\s+([\d.]+)",
                              read(logs / "3_3_place_gp.log"), "target density in 3_3_place_gp.log"))

    # Cells without tap and fill cells, area and utilization of the final report
    final_log = read(logs / "6_report.log")
    usage = need(r"^Cell type report:.*\n((?:  .*\n)+)", final_log, "cell type report in 6_report.log")
    counts = {m.group(1).strip(): int(m.group(2)) for m in re.finditer(r"^  (\S.*?)\s+(\d+)\s+[\d.]+$", usage, re.M)}
    if "Total" not in counts:
        raise Missing("no Total line in the cell type report of 6_report.log")
    d["cells"] = counts["Total"] - sum(n for k, n in counts.items() if re.search(r"tap|fill|decap|endcap", k, re.I))
    area, util = need(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", final_log,
                      "design area in 6_report.log", last=True)
    d["area"], d["util"] = float(area), float(util)

    # The flow's own worst paths, over both corners with the io_clock latency of its SDC
    body = sections(read(rep / "6_finish.rpt"), "finish")
    for name in ("report_worst_slack", "report_tns", "report_checks -path_delay max",
                 "report_checks -path_delay min"):
        if name not in body:
            raise Missing(f"no section '{name}' in 6_finish.rpt")
    d["flow_setup"] = float(need(r"^worst slack max (-?[\d.]+)", body["report_worst_slack"],
                                 "worst slack in 6_finish.rpt"))
    d["flow_tns"] = float(need(r"^tns max (-?[\d.]+)", body["report_tns"], "tns in 6_finish.rpt"))
    d["flow_max"] = worst_path(body["report_checks -path_delay max"], "the max path of 6_finish.rpt")
    d["flow_min"] = worst_path(body["report_checks -path_delay min"], "the min path of 6_finish.rpt")
    sdc = read(res / "6_final.sdc")
    d["flow_latency"] = tuple(float(need(rf"^set_clock_latency -{kind} ([\d.]+) \[get_clocks \{{?io_clock\}}?\]",
                                         sdc, f"{kind} latency of io_clock in 6_final.sdc"))
                              for kind in ("min", "max"))

    d["drc"] = int(need(r"Number of violations = (\d+)", read(logs / "5_2_route.log"),
                        "violation count in 5_2_route.log", last=True))

    # From syn/pnr_sta.tcl on the routed database and its SPEF: the flow's check
    # again, then each corner with the io_clock latency of its own tree
    figures = {}
    for line in read(sta_dir / f"{unit}.corners").splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup", "hold", "flow", "latency"):
            figures[tuple(words[:2])] = words[2:]
        else:
            figures[words[0]] = words[1:]
    if figures.get("parasitics") != ["spef"]:
        raise Missing(f"{unit}.corners is not timed on the extracted SPEF")
    for corner in ("WC", "BC"):
        latency = figures.get(("latency", corner))
        if not latency or len(latency) != 2:
            raise Missing(f"no io_clock latency at {corner} in {unit}.corners")
        d[f"latency_{corner}"] = tuple(float(x) for x in latency)
        for check in ("setup", "hold"):
            slack, violating = figures.get((check, corner), ["none", "0"])
            if slack == "none":
                raise Missing(f"no {check} path at {corner} in {unit}.corners")
            d[f"{check}_{corner}"] = (float(slack), int(violating))
    d["unrouted"] = int(need(r"^unrouted (\d+)$", read(sta_dir / f"{unit}.corners"), "unrouted count"))

    # With the flow's latency we must reproduce its worst setup and hold
    for check, flow in (("setup", d["flow_setup"]), ("hold", d["flow_min"][0])):
        ours = figures.get(("flow", check), ["none"])[0]
        if ours == "none":
            raise Missing(f"no {check} path with the flow's latency in {unit}.corners")
        if abs(float(ours) - flow) > 0.5:
            raise Missing(f"worst {check} {float(ours):.2f} ps with the flow's latency differs "
                          f"from the flow's {flow:.2f}")
    return d


def pnr_main(args):
    data, missing = [], []
    for unit in args.units:
        try:
            data.append(layout_data(args.pnr, args.sta, unit))
        except (Missing, OSError, ValueError) as err:
            missing.append(f"{unit}: {err}")

    out = [f"# make pnr: ASAP7, {PERIOD_PS:.0f} ps, after detailed routing and extraction", "",
           "Setup and hold are the worst slack (ps) with the number of violating endpoints in "
           "parentheses. WC is the slow corner (SS) and BC the fast one (FF). Each corner is "
           "timed with the io_clock latency of its own tree, the range of clock arrival (ps) "
           "at the register clock pins.", "",
           "| Unit | Parameters | Synthesis | Core utilization | Density | Cells | Area (um2) | "
           "Utilization | IO latency WC | IO latency BC | Setup WC | Setup BC | Hold WC | Hold BC | "
           "DRC | Unrouted nets |",
           "|---|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|"]
    for d in data:
        latency = " | ".join(f"{d[k][0]:.1f} to {d[k][1]:.1f}" for k in ("latency_WC", "latency_BC"))
        timing = " | ".join(f"{d[k][0]:.1f} ({d[k][1]})" for k in ("setup_WC", "setup_BC", "hold_WC", "hold_BC"))
        out.append(f"| {d['unit']} | {d['params']} | {d['synthesis']} | {d['core_util']:.0f}% | "
                   f"{d['density']:.2f} | {d['cells']:,} | {d['area']:,.0f} | {d['util']:.0f}% | "
                   f"{latency} | {timing} | {d['drc']} | {d['unrouted']} |")
    out += ["", "## Flow final report", "",
            "Worst paths over both corners with the one io_clock latency of the flow's SDC, "
            "which the summary reproduces before it times each corner on its own.", ""]
    for d in data:
        out.append(f"- {d['unit']}: worst setup {d['flow_max'][0]:.2f} ps ({d['flow_max'][1]}), "
                   f"worst hold {d['flow_min'][0]:.2f} ps ({d['flow_min'][1]}), TNS {d['flow_tns']:.2f} ps, "
                   f"io_clock latency {d['flow_latency'][0]:.1f} to {d['flow_latency'][1]:.1f} ps")
    failed = []
    for d in data:
        failed += [f"{d['unit']}: {k.replace('_', ' ')} slack {d[k][0]:.2f} ps" for k in
                   ("setup_WC", "setup_BC", "hold_WC", "hold_BC") if d[k][0] < 0]
        failed += [f"{d['unit']}: {d[k]} {what}" for k, what in
                   (("drc", "router DRC violations"), ("unrouted", "unrouted nets")) if d[k] > 0]
    text = "\n".join(out + trouble(missing, failed)) + "\n"
    (args.sta / "summary.md").write_text(text)
    print(text, end="")
    return 1 if missing or failed or not data else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", type=Path, help="synthesis runs (build/syn)")
    ap.add_argument("--pnr", type=Path, help="layout runs (build/syn)")
    ap.add_argument("--sta", type=Path, help="output of syn/pnr_sta.tcl, <unit>.corners")
    ap.add_argument("units", nargs="+")
    args = ap.parse_args()
    if args.pnr:
        if not args.sta:
            ap.error("--pnr needs --sta")
        return pnr_main(args)
    if not args.build:
        ap.error("give --build or --pnr")
    return synth_main(args)


if __name__ == "__main__":
    sys.exit(main())
