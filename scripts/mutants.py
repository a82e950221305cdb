#!/usr/bin/env python3
"""Deliberate one-line RTL faults (mutants) and the tests that must catch them.

  mutants.py draw --unit UNIT --count N --control K --test TEST --seed S [--since REV]
      draw N new lines of the unit's RTL (K of them control logic) with
      shuf --random-source=<(yes S), pick each line's fault from a fixed list of
      operators (first applicable one in a seeded order), append rows to the table.
      With --since, only lines that git blame puts on commits after REV are drawn.
  mutants.py run [--unit UNIT] [--id M001,M002]
      apply each row to a copy of the repository (git ls-files) under
      build/mutants/, run its test there with scripts/run_tests.py, and report
      KILLED / SURVIVED / NO-BUILD / TIMEOUT / GONE.  Only a failing test is a
      kill, and the test is stopped at its first failure line; a build error
      or a wall-clock time-out is none.  A survivor fails the run unless its
      note says 'waived: <reason>' (at most two such rows in the table), or
      'known: <reason>' for a survivor that is in the known-issues list until
      its catching test exists, or 'equivalent: NAME=VALUE ... [flatten]
      [unmatch=A,B]; <method>', in which case Yosys must prove the mutated
      module equal to the original at those parameters (equiv_make,
      equiv_induct), or with 'sby=FILE:TASK' pass that SymbiYosys job of formal/
      on the mutated copy.  Mutants of one testbench build share the compiler cache.
The table (dv/tests/mutants.tsv) has the columns id file line old new operator test note.
"""
import argparse
import json
import os
import random
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import run_tests as runner

ROOT = Path(__file__).resolve().parent.parent
TABLE = "dv/tests/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "note"]
HEADER = ("# Deliberate test faults (mutants), used only by scripts/mutants.py on temporary copies\n"
          "# of the repository: they are not bugs and never part of the product.  Each row is a\n"
          "# one-line change of an RTL line and the test that must catch it.  Rows are appended by\n"
          "# 'mutants.py draw'.  A row whose line changes moves to the line that now does its job,\n"
          "# and leaves only with its logic; a fault that does not build is replaced by a new draw.\n"
          "# A surviving row may say 'waived: <reason>' in the note column (at most two),\n"
          "# 'known: <reason>' while it is in the known-issues list, or 'equivalent: ...'.\n")
MAX_WAIVED = 2
# Limit of one proof on 8 CPUs, scaled by the Makefile's 8/nproc as the tests are
PROOF_TIMEOUT = 1800 * float(os.environ.get("MRD_TIME_SCALE") or 1)

# ---------------------------------------------------------------- operators
BINARY = r"(?<=[\w\)\]\}'] )"  # a binary operator follows an operand and a blank


def _sub_first(pattern, repl, text):
    new, n = re.subn(pattern, repl, text, count=1)
    return new if n else None


def _depth_at(text, pos):
    return text[:pos].count("(") - text[:pos].count(")")


def op_add_sub(t):
    m = re.search(BINARY + r"([+-])(?= [\w\(\{'$])", t)
    return t[:m.start()] + ("-" if m.group(1) == "+" else "+") + t[m.end():] if m else None


def op_lt_le(t):
    for m in re.finditer(r"(?<![<=!>])<(=?)(?![<=])", t):
        if m.group(1) == "=" and _depth_at(t, m.start()) == 0:
            continue  # non-blocking assignment, not a comparison
        return t[:m.start()] + ("<" if m.group(1) else "<=") + t[m.end():]
    return None


def op_gt_ge(t):
    for m in re.finditer(r"(?<![>=\-!<])>(=?)(?![>=])", t):
        return t[:m.start()] + (">" if m.group(1) else ">=") + t[m.end():]
    return None


def op_eq_ne(t):
    m = re.search(r"(?<![=!<>])(==|!=)(?!=)", t)
    return t[:m.start()] + ("!=" if m.group(1) == "==" else "==") + t[m.end():] if m else None


def op_land_lor(t):
    m = re.search(r"&&|\|\|", t)
    return t[:m.start()] + ("||" if m.group(0) == "&&" else "&&") + t[m.end():] if m else None


def op_and_or(t):
    m = re.search(r"(?<=\S) ([&|]) (?=\S)", t)
    if not m or t[m.start() - 1] in "&|" or t[m.end()] in "&|":
        return None
    return t[:m.start(1)] + ("|" if m.group(1) == "&" else "&") + t[m.end(1):]


def op_invert_cond(t):
    m = re.search(r"\b(if|while)\s*\(", t)
    if not m:
        return None
    depth, i = 0, m.end() - 1
    for j in range(i, len(t)):
        depth += {"(": 1, ")": -1}.get(t[j], 0)
        if depth == 0:
            return t[:i + 1] + "!(" + t[i + 1:j] + "))" + t[j + 1:]
    return None


def op_const_plus1(t):
    for m in re.finditer(r"\b(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b|(?<![\w'$.])(\d+)\b(?!')", t):
        if _in_brackets(t, m.start()):
            continue  # widths and indices give build errors, not faults
        if m.group(5) is not None:
            return t[:m.start()] + str(int(m.group(5)) + 1) + t[m.end():]
        width, base = int(m.group(1)), m.group(3).lower()
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = (int(m.group(4).replace("_", ""), radix) + 1) % (1 << width)
        digits = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        if (m.group(1), m.group(3).lower()) == ("1", "b"):
            continue  # left to bit_flip
        return t[:m.start()] + f"{width}'{m.group(2)}{m.group(3)}{digits}" + t[m.end():]
    return None


def _in_brackets(t, pos):
    return t[:pos].count("[") > t[:pos].count("]")


def op_shift(t):
    # >>> -> >> only: >> -> >>> is the same on the unsigned operands it is mostly used on
    return _sub_first(r">>>", ">>", t)


def op_drop_not(t):
    return _sub_first(r"~(?![&|^])", "", t)


def op_bit_flip(t):
    m = re.search(r"1'b([01])", t)
    return t[:m.start()] + ("1'b0" if m.group(1) == "1" else "1'b1") + t[m.end():] if m else None


OPERATORS = [("add_sub", op_add_sub), ("lt_le", op_lt_le), ("gt_ge", op_gt_ge), ("eq_ne", op_eq_ne),
             ("land_lor", op_land_lor), ("and_or", op_and_or), ("invert_cond", op_invert_cond),
             ("const_plus1", op_const_plus1), ("ashr_lshr", op_shift), ("drop_not", op_drop_not),
             ("bit_flip", op_bit_flip)]

# ---------------------------------------------------------------- candidate lines
SKIP_START = re.compile(r"^(?:(?:logic|wire|reg|bit|int|integer|input|output|inout|parameter|"
                        r"localparam|typedef|module|endmodule|package|endpackage|import|genvar|"
                        r"function|endfunction|task|endtask|begin|end|endcase|generate|endgenerate|"
                        r"always_ff|always_comb|always_latch|always|initial|final|struct|enum|for|"
                        r"foreach)\b|default\s*:\s*begin\b|\)|\.|`)")
SVA = re.compile(r"\b(assert|assume|cover|property|sequence|expect|restrict)\b")
SKIP_ANY = re.compile(r"\|->|\|=>|##|\$(error|fatal|warning|info|display|write|finish|stop|past|rose|fell|"
                      r"stable|changed|isunknown|onehot0?|countones|sampled)\b")
LOGIC = re.compile(r"(<=|=|\bif\b|\bcase\b|\?|\breturn\b)")
CONTROL_WORDS = set("state fsm valid vld cnt count counter en ena enable ready rdy start done stall "
                    "flush first last busy lock locked commit freeze slip sel mode ptr clr clear req "
                    "ack wen ren irq restart tick load hold primed armed full empty wrap update "
                    "init".split())


def is_control(text):
    if re.match(r"(end\s+)?(if|else|case|unique|priority)\b", text):
        return True
    words = re.findall(r"[A-Za-z_]\w*", text)
    return any(part.lower() in CONTROL_WORDS for w in words for part in w.split("_"))


def code_lines(path):
    """(line number, text without comment) of lines that hold logic, outside SYNTHESIS branches."""
    out, in_block, guard, in_sva = [], False, [], ""
    for num, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw
        if in_block:
            if "*/" not in text:
                continue
            text, in_block = text.split("*/", 1)[1], False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text, in_block = text.split("/*", 1)[0], True
        text = text.split("//", 1)[0].strip()
        d = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if d:
            if d.group(1) in ("ifdef", "ifndef"):
                guard.append(d.group(2) == "SYNTHESIS")
            elif d.group(1) == "endif" and guard:
                guard.pop()
            continue
        core = re.sub(r"^end\s+(?=else\b)", "", text)
        if in_sva:  # inside an assertion statement or a property/sequence declaration
            if re.search(in_sva, core):
                in_sva = ""
            continue
        m = SVA.search(core)
        if m:
            if re.match(r"(property|sequence)\b", core):
                in_sva = r"\bend(property|sequence)\b"
            elif not core.endswith(";"):
                in_sva = ";"
            continue
        if not core or any(guard) or SKIP_START.match(core) or SKIP_ANY.search(core) \
                or re.search(r"\bbegin\s*:", core):  # generate blocks: structure, not logic
            continue
        if not raw.strip().startswith(text):
            continue  # a comment inside the code: leave the line alone
        if LOGIC.search(core) and any(fn(text) for _, fn in OPERATORS):
            out.append((num, text))
    return out


def unit_files(unit):
    """RTL files of a unit: rtl/<unit>/*.sv, else the files of rtl/*/<unit>.f, else rtl/*/<unit>*.sv."""
    d = ROOT / "rtl" / unit
    short = unit[4:] if unit.startswith("mrd_") else unit
    flists = sorted(ROOT.glob(f"rtl/*/{short}.f"))
    if d.is_dir():
        files = sorted(d.glob("*.sv"))
    elif flists:
        files = [ROOT / w for w in flists[0].read_text().split() if w.endswith(".sv")]
    else:
        files = sorted(set(ROOT.glob(f"rtl/*/{unit}*.sv")) | set(ROOT.glob(f"rtl/*/mrd_{unit}*.sv")))
    return [f.relative_to(ROOT).as_posix() for f in files if "/gen/" not in f.as_posix()]


# ---------------------------------------------------------------- table
def read_table(path):
    rows = []
    for raw in (Path(path).read_text().splitlines() if Path(path).exists() else []):
        if not raw.strip() or raw.startswith("#") or raw.startswith("id\t"):
            continue
        f = raw.split("\t")
        f += [""] * (len(COLUMNS) - len(f))
        rows.append(dict(zip(COLUMNS, f)))
    return rows


def write_rows(path, rows):
    with open(path, "a") as fh:
        for r in rows:
            fh.write("\t".join(str(r[c]) for c in COLUMNS) + "\n")


def list_tests(path):
    names = set()
    for raw in Path(path).read_text().splitlines():
        w = raw.split("#", 1)[0].split()
        if w:
            names.add(w[0])
    return names


def shuf(items, seed):
    res = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {int(seed)})"],
                         input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [x for x in res.stdout.splitlines() if x]


def lines_since(path, since):
    """Line numbers of path that git blame puts on commits not reachable from since."""
    res = subprocess.run(["git", "blame", "--porcelain", f"{since}..", "--", path], cwd=ROOT,
                         capture_output=True, text=True)
    if res.returncode != 0:
        sys.exit(f"draw: git blame {since}.. {path} failed: {res.stderr.strip()}")
    owner, boundary, current = {}, set(), None
    for raw in res.stdout.splitlines():
        m = re.match(r"([0-9a-f]{40}) \d+ (\d+)", raw)
        if m:
            current = m.group(1)
            owner[int(m.group(2))] = current
        elif raw == "boundary" and current:
            boundary.add(current)
    return {num for num, commit in owner.items() if commit not in boundary}


def cmd_draw(args):
    table = ROOT / args.table
    if args.test not in list_tests(ROOT / args.list):
        sys.exit(f"draw: test '{args.test}' is not in {args.list}")
    files = unit_files(args.unit)
    if not files:
        sys.exit(f"draw: no RTL files for unit '{args.unit}' (rtl/{args.unit}/ or rtl/*/{args.unit}*.sv)")
    rows = read_table(table)
    taken = {(r["file"], r["line"]) for r in rows}
    ctrl, data, text = [], [], {}
    for f in files:
        fresh = lines_since(f, args.since) if args.since else None
        for num, t in code_lines(ROOT / f):
            if (f, str(num)) in taken or (fresh is not None and num not in fresh):
                continue
            key = f"{f}:{num}"
            text[key] = t
            (ctrl if is_control(t) else data).append(key)
    want_ctrl, want_data = args.control, args.count - args.control
    if want_ctrl > len(ctrl) or want_data > len(data) or want_data < 0:
        sys.exit(f"draw: unit {args.unit} has {len(ctrl)} control and {len(data)} datapath candidate "
                 f"lines; asked for {want_ctrl} and {want_data}")
    picked = shuf(ctrl, args.seed)[:want_ctrl] + shuf(data, args.seed)[:want_data]
    next_id = max([int(r["id"].lstrip("M")) for r in rows if r["id"].lstrip("M").isdigit()] + [0]) + 1
    new_rows = []
    for key in picked:
        f, num = key.rsplit(":", 1)
        full = Path(ROOT / f).read_text().splitlines()[int(num) - 1].strip()
        order = OPERATORS[:]
        random.Random(f"{args.seed}:{key}").shuffle(order)
        for name, fn in order:
            code = text[key]
            mutated = fn(code)
            if mutated and full.startswith(code):
                new = mutated + full[len(code):]
                break
        else:
            continue
        new_rows.append({"id": f"M{next_id:03d}", "file": f, "line": num, "old": full, "new": new,
                         "operator": name, "test": args.test, "note": ""})
        next_id += 1
    if not table.exists():
        table.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    write_rows(table, new_rows)
    for r in new_rows:
        kind = "control" if r["file"] + ":" + r["line"] in ctrl else "datapath"
        print(f"{r['id']} {kind:8s} {r['file']}:{r['line']} {r['operator']}: {r['old']}  ->  {r['new']}")
    print(f"draw: appended {len(new_rows)} rows to {args.table}")


# ---------------------------------------------------------------- run
def repo_files():
    try:
        out = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                             cwd=ROOT, capture_output=True, check=True).stdout.decode()
        return [f for f in out.split("\0") if f and (ROOT / f).is_file()]
    except (subprocess.CalledProcessError, FileNotFoundError):
        return [p.relative_to(ROOT).as_posix() for p in ROOT.rglob("*")
                if p.is_file() and not p.relative_to(ROOT).parts[0] in ("build", ".git")]


def copy_repo(files, dest):
    if dest.exists():
        shutil.rmtree(dest)
    for f in files:
        (dest / f).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / f, dest / f)


def find_line(row, lines):
    """Index of the row's line in lines (its number, else the one line that reads old)."""
    num = int(row["line"])
    hits = [i for i, ln in enumerate(lines) if ln.strip() == row["old"]]
    if 0 < num <= len(lines) and lines[num - 1].strip() == row["old"]:
        return num - 1, ""
    if len(hits) == 1:
        return hits[0], f"line moved to {hits[0] + 1}"
    return None, f"line {num} no longer reads '{row['old']}'"


def apply_row(row, copy):
    """Apply the row's change in the copy; returns (ok, message)."""
    path = copy / row["file"]
    if not path.exists():
        return False, f"file {row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    idx, msg = find_line(row, lines)
    if idx is None:
        return False, msg
    indent = lines[idx][:len(lines[idx]) - len(lines[idx].lstrip())]
    lines[idx] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True, msg


# Lines a testbench prints only on a failure, and that are followed by its
# TEST FAILED line at the end
FIRST_FAILURE = re.compile(rb"^(ERROR|TEST FAILED)|%Error|Assertion failed", re.M)


def sims_of(binary):
    """Process ids running this simulator binary (one mutant's own copy)."""
    pids = []
    for proc in Path("/proc").iterdir():
        if proc.name.isdigit():
            try:
                if os.readlink(proc / "exe") == str(binary):
                    pids.append(int(proc.name))
            except OSError:
                pass
    return pids


def watch_log(build_dir, test, finished, first):
    """Stop the mutant's simulation at the first failure line of its log."""
    log = build_dir / "logs" / f"{test}.log"
    seen = 0
    while not finished.wait(0.5):
        try:
            text = log.read_bytes()
        except OSError:
            continue
        text = text[:text.rfind(b"\n") + 1]
        m = FIRST_FAILURE.search(text, seen)
        seen = len(text)
        if not m:
            continue
        start = text.rfind(b"\n", 0, m.start()) + 1
        first.append(text[start:text.index(b"\n", m.start())].decode(errors="replace").strip())
        sim = re.search(rb"^\$ (\S+/sim) ", text, re.M)
        if sim:
            for pid in sims_of(Path(sim.group(1).decode()).resolve()):
                try:
                    os.kill(pid, 9)
                except OSError:
                    pass
        return


def line_buffered(env):
    """Line-buffered stdout for the simulator, which writes its log through stdio.

    Without it the log fills in 4 KB blocks and a failure line is seen only
    at the end.  Returns False if coreutils' libstdbuf is not there.
    """
    for lib in ("/usr/libexec/coreutils/libstdbuf.so", "/usr/lib/coreutils/libstdbuf.so"):
        if Path(lib).exists():
            env["LD_PRELOAD"] = " ".join(x for x in (env.get("LD_PRELOAD", ""), lib) if x)
            env["_STDBUF_O"] = "L"
            return True
    return False


def run_tests(copy, tests, build_dir, jobs, timeout, env, opt_fast="", stop_early=False):
    """Run tests in copy; returns (results, build CPU s, test CPU s, first failure line)."""
    cmd = [sys.executable, "scripts/run_tests.py", "--build-dir", str(build_dir), "--jobs", str(jobs),
           "--timeout", str(timeout)] + [a for t in tests for a in ("--test", t)]
    if opt_fast:
        cmd.append(f"--opt-fast={opt_fast}")
    log = build_dir.parent / (build_dir.name + ".out")
    build_dir.mkdir(parents=True, exist_ok=True)
    finished, first = threading.Event(), []
    watcher = None
    if stop_early and len(tests) == 1 and line_buffered(env):
        watcher = threading.Thread(target=watch_log, args=(build_dir, tests[0], finished, first),
                                   daemon=True)
        watcher.start()
    with open(log, "w") as fh:
        subprocess.run(cmd, cwd=copy, stdout=fh, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                       env=env)
    finished.set()
    if watcher:
        watcher.join()
    res = build_dir / "results.json"
    results = json.loads(res.read_text()) if res.exists() else {}
    builds = build_dir / "builds.json"
    build_cpu = sum(b.get("cpu_seconds", 0.0) for b in json.loads(builds.read_text()).values()) \
        if builds.exists() else 0.0
    test_cpu = sum(r.get("cpu_seconds", 0.0) for r in results.values())
    return results, build_cpu, test_cpu, (first[0] if first else "")


def mutant_env(copy):
    env = dict(os.environ)
    for var in ("DFTS", "LW", "SNR", "SEED", "FORMAT", "PARALLEL"):
        env.pop(var, None)  # the table's test runs as listed
    # The compiler cache is the one make test uses (CCACHE_DIR, else ccache's
    # own default outside the clone), so that the mutants find the objects of
    # the unmutated testbenches and of earlier runs. Paths below the copy are
    # hashed as relative ones.
    env["CCACHE_BASEDIR"] = str(copy)
    env["CCACHE_NOHASHDIR"] = "1"
    # Verilator otherwise joins the fast code into one file per build job,
    # which a one-line change makes the compiler redo whole.  Compiled file
    # by file, a mutant misses the cache only in the few files it changes.
    env["VERILATOR_FLAGS"] = " ".join(x for x in (env.get("VERILATOR_FLAGS", ""),
                                                   "--output-groups 0") if x)
    return env


def prove_equivalent(row, bdir):
    """Prove a surviving mutant equal to the original module with Yosys equiv_induct.

    The note reads 'equivalent: NAME=VALUE ...' with the module parameters to
    prove at, and may go on after a semicolon with the method and run time.
    The word 'flatten' proves through the submodules, and 'unmatch=A,B' leaves
    those signals out of the matching, for a register that differs only while
    everything it drives is held in reset. 'sby=FILE:TASK' runs the SymbiYosys
    job formal/FILE.sby TASK on a mutated copy of the repository instead, for a
    mutant whose registers differ from the original's but whose outputs that
    the job checks against its reference do not.
    """
    module = Path(row["file"]).stem
    words = row["note"].split(":", 1)[1].split(";", 1)[0].split()
    jobs = [w.split("=", 1)[1] for w in words if w.startswith("sby=")]
    if jobs:
        return prove_by_sby(row, bdir, jobs[0])
    params = [w for w in words if "=" in w and not w.startswith(("unmatch=", "sby="))]
    unmatched = [n for w in words if w.startswith("unmatch=") for n in w.split("=", 1)[1].split(",")]
    flat = "flatten" in words
    work = bdir / "equiv" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    lines = (ROOT / row["file"]).read_text().split("\n")
    idx, msg = find_line(row, lines)
    if idx is None:
        return False, msg
    # The gate must differ from the original, or the proof shows nothing
    mutated = lines[idx].replace(row["old"], row["new"], 1)
    if mutated == lines[idx]:
        return False, f"line {idx + 1} is unchanged by the row"
    lines[idx] = mutated
    gate = "\n".join(lines).replace(f"module {module}", f"module {module}_mutant", 1)
    (work / "gate.sv").write_text(gate)
    sizes = " ".join(f"-G {p}" for p in params)
    read = f"read_slang --ignore-assertions -f {ROOT}/rtl/mrd.f"
    if flat:
        # flatten drops every module but the top, so the two sides are read
        # and flattened one after the other
        steps = [f"{read} --top {module} {sizes}", "proc", "flatten", "design -stash gold",
                 f"{read} {work}/gate.sv --top {module}_mutant {sizes}", "proc", "flatten",
                 f"design -copy-from gold -as {module} {module}"]
    else:
        steps = [f"{read} {work}/gate.sv --top {module} --top {module}_mutant {sizes}", "proc"]
    blacklist = ""
    if unmatched:
        (work / "unmatched.txt").write_text("\n".join(unmatched) + "\n")
        blacklist = f"-blacklist {work}/unmatched.txt "
    script = "\n".join(steps + [
        "memory", "opt_clean",
        f"equiv_make {blacklist}{module} {module}_mutant equiv", "hierarchy -top equiv",
        # Merge the logic that both sides share, so that only the cone of the
        # changed line is left to the SAT solver
        "opt_clean", "opt_merge -share_all", "opt_clean",
        "equiv_simple -seq 2", "equiv_induct", "equiv_status -assert", ""])
    (work / "prove.ys").write_text(script)
    start = time.time()
    with open(work / "prove.log", "w") as fh:
        try:
            done = subprocess.run(["yosys", "-q", "-s", str(work / "prove.ys")], stdout=fh,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return False, f"equivalence proof timed out after {PROOF_TIMEOUT:.0f} s ({work / 'prove.log'})"
    if done.returncode == 0:
        return True, (f"proved equal to the original by equiv_induct in {time.time() - start:.0f} s "
                      f"({work / 'prove.log'})")
    return False, f"equivalence not proved ({work / 'prove.log'})"


def prove_by_sby(row, bdir, job):
    """Run a SymbiYosys job of formal/ on a mutated copy; a pass is a proof."""
    sby, _, task = job.partition(":")
    work = bdir / "equiv" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    tree = work / "tree"
    copy_repo(repo_files(), tree)
    ok, msg = apply_row(row, tree)
    if not ok:
        return False, msg
    if not (tree / "formal" / f"{sby}.sby").exists():
        return False, f"no SymbiYosys job formal/{sby}.sby"
    run = work / "sby"
    cmd = ["sby", "-f", f"{sby}.sby"] + ([task] if task else []) + ["-d", str(run)]
    start = time.time()
    with open(work / "prove.log", "w") as fh:
        try:
            subprocess.run(cmd, cwd=tree / "formal", stdout=fh, stderr=subprocess.STDOUT,
                           stdin=subprocess.DEVNULL, timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return False, f"SymbiYosys job {job} timed out after {PROOF_TIMEOUT:.0f} s ({work / 'prove.log'})"
        except FileNotFoundError:
            return False, "sby is not installed"
    status = (run / "status").read_text().split() if (run / "status").exists() else []
    if status[:1] == ["PASS"]:
        return True, (f"passed SymbiYosys job {job} on the mutated copy in {time.time() - start:.0f} s "
                      f"({work / 'prove.log'})")
    return False, f"SymbiYosys job {job} gave {' '.join(status) or 'no status'} ({work / 'prove.log'})"


# The tests of the mrd_eqad loop report a failure only at their end, and at -O0
# they took about seven times as long as at -Os (eqad_dd_qpsk_p16 109 against 16
# CPU s).  Its mutants differ from each other in one small C++ file and share
# the large testbench file through the compiler cache, so they are built at -Os.
# The unit testbenches that make test takes at -Os for their long runs are built
# at -O0 here, because a mutant run stops at its first failure (at -Os the 48
# rows of those testbenches took 671 CPU s against 503 at -O0).
OPT_FAST_BY_BUILD = {("tb_mrd_eqad_loop", 16): "-Os"} | {key: "-O0" for key in runner.LONG_RUNS}


def build_keys(list_path):
    """Test name to its testbench build (top, file list, PARALLEL, defines)."""
    tests, _ = runner.parse_list(list_path)
    return {t.name: t.key() for t in tests}


def cmd_run(args):
    table = ROOT / args.table
    rows = read_table(table)
    if args.unit:
        files = set(unit_files(args.unit))
        rows = [r for r in rows if r["file"] in files]
    if args.id:
        wanted = {i for arg in args.id for i in arg.split(",") if i}
        rows = [r for r in rows if r["id"] in wanted]
    bdir = (ROOT / args.build_dir).resolve()
    shutil.rmtree(bdir / "logs", ignore_errors=True)
    (bdir / "logs").mkdir(parents=True, exist_ok=True)
    known_tests = list_tests(ROOT / args.list)
    keys = build_keys(ROOT / args.list)
    files = repo_files()
    nproc = args.jobs
    failed_rows, results = [], {}
    cpu = {"baseline": 0.0, "build": 0.0, "test": 0.0}

    # Baseline: each catching test must pass on the unmodified tree.  With
    # --baseline-wait the mutants run beside the test run that writes the
    # baseline, and are judged once it is there.
    tests = sorted({r["test"] for r in rows if r["test"] in known_tests})
    baseline = {}

    def load_baseline():
        if args.baseline and Path(args.baseline).exists():
            baseline.update(json.loads(Path(args.baseline).read_text()))
        missing = [t for t in tests if t not in baseline]
        if missing:
            base = bdir / "baseline"
            copy_repo(files, base)
            res, build_cpu, test_cpu, _ = run_tests(base, missing, base / "build" / "t", nproc,
                                                    args.timeout, mutant_env(base), args.opt_fast)
            baseline.update(res)
            cpu["baseline"] += build_cpu + test_cpu
            shutil.rmtree(base, ignore_errors=True)

    deferred = bool(args.baseline_wait and args.baseline and not Path(args.baseline).exists())
    if not deferred:
        load_baseline()

    def one(row):
        status, msg = one_run(row)
        if status == "SURVIVED" and row["note"].startswith("equivalent:"):
            proved, detail = prove_equivalent(row, bdir)
            return ("EQUIVALENT", detail) if proved else ("SURVIVED", detail)
        return status, msg

    def one_run(row):
        test = row["test"]
        if test not in known_tests:
            return "NO-TEST", f"test '{test}' is not in {args.list}"
        if not deferred and baseline.get(test, {}).get("status") != "PASS":
            return "BASELINE-FAIL", f"test '{test}' does not pass on the unmodified tree"
        copy = bdir / row["id"]
        copy_repo(files, copy)
        ok, msg = apply_row(row, copy)
        if not ok:
            shutil.rmtree(copy, ignore_errors=True)
            return "GONE", msg + " (move the row to the line that does its job now)"
        # One build job and one simulation per mutant, and as many mutants
        # at a time as there are CPUs
        top, _, parallel, _ = keys[test]
        opt_fast = OPT_FAST_BY_BUILD.get((top, parallel), args.opt_fast)
        found, build_cpu, test_cpu, first = run_tests(copy, [test], copy / "build" / "t", 1,
                                                      args.timeout, mutant_env(copy), opt_fast,
                                                      stop_early=not args.full_run)
        cpu["build"] += build_cpu
        cpu["test"] += test_cpu
        res = found.get(test)
        if res:
            log = copy / (res["build_log"] if res["build_failed"] else res["log"])
            if log.exists():
                shutil.copy(log, bdir / "logs" / f"{row['id']}.log")
        if not args.keep:
            shutil.rmtree(copy, ignore_errors=True)
        if res is None:
            return "NO-BUILD", "run_tests.py gave no result"
        if res["build_failed"]:
            return "NO-BUILD", "build error (remove the row)"
        if res["timeout"]:
            return "TIMEOUT", "wall-clock time-out is no kill"
        if res["status"] == "PASS":
            return "SURVIVED", msg
        reason = f"stopped at its first failure: {first}" if first else res["reason"]
        return "KILLED", reason + ("; " + msg if msg else "")

    workers = max(1, min(len(rows), args.workers or nproc))
    # Mutants are grouped by testbench build.  The first of each build
    # compiles alone, and the others of that build wait for it, so that they
    # find every object that their one changed line leaves alone in the
    # compiler cache.
    group = {r["id"]: keys.get(r["test"], r["test"]) for r in rows}
    leaders, first_done = {}, {}
    for r in rows:
        if group[r["id"]] not in leaders:
            leaders[group[r["id"]]] = r["id"]
            first_done[group[r["id"]]] = threading.Event()

    def is_leader(row):
        return leaders[group[row["id"]]] == row["id"]

    def ordered(row):
        if not is_leader(row):
            first_done[group[row["id"]]].wait()
        try:
            return one(row)
        finally:
            if is_leader(row):
                first_done[group[row["id"]]].set()

    order = list(leaders)
    queue = [r for r in rows if is_leader(r)] + \
        sorted((r for r in rows if not is_leader(r)), key=lambda r: order.index(group[r["id"]]))
    with ThreadPoolExecutor(workers) as pool:
        submitted = {r["id"]: pool.submit(ordered, r) for r in queue}
        futures = [(r, submitted[r["id"]]) for r in rows]
        if deferred:
            for _, fut in futures:
                fut.result()
            limit = time.time() + args.baseline_wait
            while not Path(args.baseline).exists() and time.time() < limit:
                time.sleep(5)
            load_baseline()
        for row, fut in futures:
            status, msg = fut.result()
            test = row["test"]
            if deferred and status != "NO-TEST" and \
                    baseline.get(test, {}).get("status") != "PASS":
                status, msg = "BASELINE-FAIL", f"test '{test}' does not pass on the unmodified tree"
            waived = row["note"].startswith("waived:")
            if status == "SURVIVED" and waived:
                status = "SURVIVED-WAIVED"
            elif status == "SURVIVED" and row["note"].startswith("known:"):
                status = "SURVIVED-KNOWN"
            results[status] = results.get(status, 0) + 1
            log = bdir / "logs" / f"{row['id']}.log"
            print(f"{status:15s} {row['id']} {row['file']}:{row['line']} {row['operator']:11s} "
                  f"test={row['test']} {msg}" + (f"  {log}" if log.exists() else ""), flush=True)
            if status not in ("KILLED", "SURVIVED-WAIVED", "SURVIVED-KNOWN", "EQUIVALENT"):
                failed_rows.append(row["id"])
    n_waived = sum(1 for r in read_table(table) if r["note"].startswith("waived:"))
    if n_waived > MAX_WAIVED:
        print(f"mutants: {n_waived} rows are waived, at most {MAX_WAIVED} are allowed")
        failed_rows.append("waivers")
    print(f"mutants: {len(rows)} rows, " + ", ".join(f"{k.lower()} {v}" for k, v in sorted(results.items()))
          if results else "mutants: table has no rows")
    print(f"mutants: CPU s of the builds {cpu['build']:.0f}, of the test runs {cpu['test']:.0f}, "
          f"of the baseline {cpu['baseline']:.0f}")
    print(f"{results.get('KILLED', 0)} passed, {len(failed_rows)} failed")
    return 1 if failed_rows else 0


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("--table", default=TABLE, help=f"mutant table (default {TABLE})")
    ap.add_argument("--list", default="dv/tests/list", help="test list")
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw", help="draw new rows")
    d.add_argument("--unit", required=True)
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--control", type=int, required=True)
    d.add_argument("--test", required=True)
    d.add_argument("--seed", type=int, required=True)
    d.add_argument("--since", help="draw only lines changed after this commit (git blame)")
    r = sub.add_parser("run", help="run the table")
    r.add_argument("--unit")
    r.add_argument("--id", action="append", default=[], help="run only these rows (M001,M002 ...)")
    r.add_argument("--full-run", action="store_true",
                   help="run each mutant's test to its end rather than stop it at its first failure")
    r.add_argument("--build-dir", default="build/mutants")
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="CPUs to use")
    r.add_argument("--workers", type=int, default=int(os.environ.get("MUTANT_WORKERS") or 0),
                   help="mutants at a time (default jobs)")
    r.add_argument("--timeout", type=float, default=600, help="wall-clock limit of one test run")
    # A mutant's unit build costs far more than its test run, and the model
    # gives the same results at every optimization level
    r.add_argument("--opt-fast", default="-O0",
                   help="g++ optimization of the mutants' fast code (default -O0)")
    r.add_argument("--baseline", help="results.json of a run_tests.py run of the unmodified tree")
    r.add_argument("--baseline-wait", type=float, default=0,
                   help="if the baseline file is not there yet, run the mutants first and wait up to "
                        "this many seconds for it")
    r.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = ap.parse_args()
    return cmd_draw(args) if args.cmd == "draw" else cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
