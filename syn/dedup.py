#!/usr/bin/env python3
"""Merge identical module copies in an RTLIL file.

read_slang --keep-hierarchy gives every instance its own module, named
<module>$<instance path>.  Copies whose bodies match after numbering their
generated names are merged, children before parents, so each unique module is
synthesized once.  A module left with one variant takes its source name, the
others get a numbered suffix.

  syn/dedup.py IN.rtlil OUT.rtlil MAP.tsv TOP

MAP.tsv lists every module under TOP with its instance count and the first
instance it stands for. A left-out module (a black box) is listed too, and
BOXES.tsv beside MAP.tsv gives its instances per parameter set, which the
flow drops from the netlist.
"""
import re
import sys
from collections import defaultdict

AUTO_NAME = re.compile(r"\$[^\s$]*\$[^\s]*")


def split_modules(text):
    """Header lines, then (name, lines) per module including its attributes."""
    lines = text.split("\n")
    header, modules, pending, cur = [], [], [], None
    for line in lines:
        if cur is None:
            if line.startswith("module "):
                cur = (line.split()[1], pending + [line])
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            else:
                header.extend(pending)
                pending = []
                header.append(line)
        else:
            cur[1].append(line)
            if line == "end":
                modules.append(cur)
                cur = None
    assert cur is None and not pending, "unterminated module"
    return header, modules


def cell_types(lines, names):
    out = []
    for line in lines:
        parts = line.split()
        if len(parts) == 3 and parts[0] == "cell" and parts[1] in names:
            out.append(parts[1])
    return out


def retype(lines, mapping):
    out = []
    for line in lines:
        parts = line.split()
        if len(parts) == 3 and parts[0] == "cell" and parts[1] in mapping:
            indent = line[:len(line) - len(line.lstrip())]
            line = f"{indent}cell {mapping[parts[1]]} {parts[2]}"
        out.append(line)
    return out


def body_key(lines):
    """Module text without its name and with generated names numbered."""
    numbers = {}

    def number(m):
        return "$n" + str(numbers.setdefault(m.group(0), len(numbers)))

    body = [ln for ln in lines if not ln.startswith("module ") and "attribute \\src" not in ln]
    return "\n".join(AUTO_NAME.sub(number, ln) for ln in body)


def box_params(lines, boxes):
    """Parameters of every black-box cell of a module, as (type, "NAME=VALUE ...")."""
    out, cur = [], None
    for line in lines:
        parts = line.split()
        if parts[:1] == ["cell"]:
            cur = (parts[1], []) if parts[1] in boxes else None
        elif parts[:1] == ["end"] and cur is not None:
            out.append((cur[0], " ".join(sorted(cur[1]))))
            cur = None
        elif cur is not None and parts[:1] == ["parameter"]:
            cur[1].append(f"{parts[-2].lstrip(chr(92))}={const_value(parts[-1])}")
    return out


def const_value(text):
    """A binary RTLIL constant (32'00...101) as a decimal string, else as written."""
    m = re.fullmatch(r"(\d+)'([01]+)", text)
    if m:
        return str(int(m.group(2), 2))
    return text


def base_name(name):
    return name.lstrip("\\").split("$", 1)[0]


def box_path(map_path):
    return map_path[:-len("modules.tsv")] + "boxes.tsv" if map_path.endswith("modules.tsv") \
        else map_path + ".boxes"


def main():
    src, dst, map_path, top = sys.argv[1:5]
    header, modules = split_modules(open(src).read())
    by_name = dict(modules)
    names = set(by_name)
    children = {n: cell_types(ls, names) for n, ls in modules}

    # Children first
    order, seen = [], set()

    def visit(n):
        if n in seen:
            return
        seen.add(n)
        for c in children[n]:
            visit(c)
        order.append(n)

    for n, _ in modules:
        visit(n)

    canon, first_of = {}, {}
    for n in order:
        lines = retype(by_name[n], canon)
        by_name[n] = lines
        key = (base_name(n), body_key(lines))
        if key in first_of:
            canon[n] = first_of[key]
        else:
            first_of[key] = n

    kept = [n for n in order if n not in canon]

    # A left-out module is an empty box, and OpenSTA reads no parameters on
    # an instance, so its instances lose them.  Their parameters are kept in
    # BOXES.tsv, where the summary reads how many slices a box stands for.
    boxes = {n for n in names if "attribute \\blackbox 1" in by_name[n]}
    box_cells = {n: box_params(by_name[n], boxes) for n in names}
    for n in kept:
        lines, inside = [], False
        for ln in by_name[n]:
            parts = ln.split()
            if parts[:1] == ["cell"]:
                inside = parts[1] in boxes
            elif parts[:1] == ["end"]:
                inside = False
            if inside and parts[:1] == ["parameter"]:
                continue
            lines.append(ln)
        by_name[n] = lines

    # Readable names
    variants = defaultdict(list)
    for n in kept:
        variants[base_name(n)].append(n)
    rename = {}
    for base, group in variants.items():
        for i, n in enumerate(group):
            rename[n] = "\\" + base if len(group) == 1 else f"\\{base}_v{i + 1}"
    full = {n: rename[canon.get(n, n)] for n in names}

    # Instance counts under the top
    count = defaultdict(int)
    box_count = defaultdict(int)

    def walk(n, k):
        count[full[n]] += k
        for box, params in box_cells[n]:
            box_count[(full[box].lstrip(chr(92)), params)] += k
        for c in children[n]:
            walk(c, k)

    walk("\\" + top, 1)

    out = list(header)
    for n, _ in modules:
        if n in canon:
            continue
        lines = retype(by_name[n], full)
        lines = [f"module {rename[n]}" if ln.startswith("module ") else ln for ln in lines]
        out.extend(lines)
    open(dst, "w").write("\n".join(out))

    with open(map_path, "w") as f:
        f.write("module\tinstances\tfirst_instance\n")
        for n in kept:
            if count[rename[n]]:
                f.write(f"{rename[n].lstrip(chr(92))}\t{count[rename[n]]}\t{n.lstrip(chr(92))}\n")
    with open(box_path(map_path), "w") as f:
        f.write("module\tinstances\tparameters\n")
        for (box, params), k in sorted(box_count.items()):
            f.write(f"{box}\t{k}\t{params or '-'}\n")
    merged = len(names) - len(kept)
    print(f"syn_dedup: {len(names)} modules, {merged} merged, {len(kept)} kept")
    return 0


if __name__ == "__main__":
    sys.exit(main())
