#!/usr/bin/env python3
"""Simulation inputs for a synthesized unit netlist (make netlist-test, netlist-x).

  syn/netlist.py test NETLIST UNIT PARALLEL CELL_DIR OUT_DIR [TEST]
  syn/netlist.py xtb NETLIST UNIT PARALLEL OUT.v
  syn/netlist.py compare NETLIST UNIT PARALLEL CELL_DIR OUT_DIR [TEST]

Each command also takes --slice MODULE[@NAME=VALUE]=NETLIST, once per module
that the unit's synthesis left out (SYN_SLICES_<unit> in the Makefile).  The
slice's netlist is added under the unit's netlist; a one-slot slice of
SLOT_SLICES is instantiated once per slot of the unit, and a slice of
PARAM_SLICES is renamed after its parameter value.  --stub MODULE replaces
a module below the unit's netlist by its ports with every output unknown.  With --hier, test
and compare mark every module below the unit as a hierarchical block for
Verilator --hierarchical, and with --assign they write every cell instance
as the function of its model.  --rtl MODULE runs a slice of PARAM_SLICES from
its RTL, and --only MODULE makes test run the unit's RTL with only that slice
from its netlists, so that a unit too large for one build is run in two parts.

test writes OUT_DIR/gates.v (the netlist under a wrapper that takes the
testbench's parameter), cells.v, tb.f and a one-test list for
scripts/run_tests.py: TEST, or the first test of the unit's testbench at
PARALLEL in dv/tests/list.  TEST may also be a test of a module that the
unit's netlist holds.

compare writes the same for a run in which the RTL drives the testbench and
the netlist runs beside it on the same inputs.  Every output is compared at
each falling clock edge from the first edge after reset, each difference is
counted, and the run fails when an output of dv/netlist/control_outputs.txt
differs.  An output of dv/netlist/held_outputs.txt also fails the run when
it differs in or after the first cycle of its strobe in the RTL, and its
differences before that are counted apart.  Other data outputs are only
reported, because a register without reset starts from different random
values in the two models and keeps them until it is first loaded.
"""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONTROL = ROOT / "dv/netlist/control_outputs.txt"
HELD = ROOT / "dv/netlist/held_outputs.txt"
RESET_CYCLES = 16
CHECK_CYCLES = 100

# One-slot slices: module, output that holds one word per slot, and the
# window inputs with the elements that one slot reads.  Slot s of the
# unit's module reads window elements s to s + SPAN - 1, and an unpacked
# array port holds element 0 in its top bits.
SLOT_SLICES = {
    "mrd_eq_mac": {"slot_output": "o_sym", "windows": ("i_win_a", "i_win_b"), "span": 11},
}

# Slices run once per value of a parameter: the parameter, and the part of
# an instance name that gives the value less the offset (the stage slot
# g_slot[k] of mrd_sbps_chain holds STAGE k + 1)
PARAM_SLICES = {
    "mrd_sbps_rotate": {"parameter": "STAGE", "instance": r"g_slot\[(\d+)\]", "offset": 1},
}

# --slice MODULE=NETLIST, --stub MODULE and --hier from the command line
slices = {}
stubs = set()
options = {"hier": False, "assign": False}
# --rtl MODULE: a slice simulated from its RTL; --only MODULE: only that slice from its netlists
rtl_modules = set()
only_modules = set()
# RTL wrappers stay out of the hierarchical blocks, Verilator inlines them
plain_modules = set()


def write(path, text):
    """Write text to path unless it already holds it.

    An unchanged file keeps its date, so that Verilator (--skip-identical)
    does not convert the netlist again on a rerun.
    """
    path = Path(path)
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def top_ports(text, unit):
    """Direction, width and name of each port of module UNIT, in order."""
    m = re.search(rf"^module {unit}\((.*?)\);\n(.*?)^endmodule", text, re.M | re.S)
    if not m:
        raise SystemExit(f"netlist.py: no module {unit} in the netlist")
    order = [p.strip() for p in m.group(1).replace("\n", " ").split(",")]
    decl = {}
    for d, rng, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+);", m.group(2), re.M):
        decl[name] = (d, rng.strip())
    missing = [p for p in order if p not in decl]
    if missing:
        raise SystemExit(f"netlist.py: no declaration of {', '.join(missing)} in {unit}")
    return [(decl[p][0], decl[p][1], p) for p in order]


def rename_modules(text, suffix):
    """Every module of text and its instances renamed with suffix."""
    modules = re.findall(r"^module (\w+)\(", text, re.M)
    text = re.sub(r"^module (\w+)\(", rf"module \1{suffix}(", text, flags=re.M)
    if modules:
        text = re.sub(rf"^(\s*)({'|'.join(map(re.escape, modules))})(\s)", rf"\1\2{suffix}\3", text, flags=re.M)
    return text


def slot_slice(module, text, parallel):
    """MODULE at PARALLEL slots from its one-slot netlist, renamed MODULE_slot."""
    shape = SLOT_SLICES[module]
    ports = top_ports(text, module)
    widths = {}
    for _, rng, name in ports:
        m = re.match(r"\[(\d+):(\d+)\]", rng)
        widths[name] = int(m[1]) - int(m[2]) + 1 if m else 1
    slots = int(parallel)
    unit_width = {}
    for _, _, name in ports:
        if name in shape["windows"]:
            element = widths[name] // shape["span"]
            unit_width[name] = element * (shape["span"] + slots - 1)
        elif name == shape["slot_output"]:
            unit_width[name] = widths[name] * slots
        else:
            unit_width[name] = widths[name]
    lines = [f"module {module}({', '.join(n for _, _, n in ports)});"]
    for direction, _, name in ports:
        rng = f"[{unit_width[name] - 1}:0] " if unit_width[name] > 1 else ""
        lines.append(f"  {direction} {rng}{name};")
    lines += ["  genvar s;", f"  for (s = 0; s < {slots}; s = s + 1) begin : g_slot",
              f"    {module}_slot u_slot ("]
    conn = []
    for _, _, name in ports:
        if name in shape["windows"]:
            element = widths[name] // shape["span"]
            conn.append(f"      .{name}({name}[{element}*({slots - 1}-s) +: {widths[name]}])")
        elif name == shape["slot_output"]:
            conn.append(f"      .{name}({name}[{widths[name]}*s +: {widths[name]}])")
        else:
            conn.append(f"      .{name}({name})")
    lines += [c + ("," if i < len(conn) - 1 else "") for i, c in enumerate(conn)]
    lines += ["    );", "  end", "endmodule", ""]
    return rename_modules(text, "_slot") + "\n" + "\n".join(lines)


def x_stub(text, module):
    """MODULE of text with its ports only and every output unknown."""
    ports = top_ports(text, module)
    lines = [f"module {module}({', '.join(n for _, _, n in ports)});"]
    for direction, rng, name in ports:
        lines.append(f"  {direction} {rng + ' ' if rng else ''}{name};")
    for direction, rng, name in ports:
        if direction == "output":
            width = int(re.match(r"\[(\d+):", rng)[1]) + 1 if rng else 1
            lines.append(f"  assign {name} = {{{width}{{1'bx}}}};")
    return "\n".join(lines + ["endmodule", ""])


def stub_module(text, name):
    """The definition of module NAME in text replaced by its X stub."""
    m = re.search(rf"(?ms)^module {re.escape(name)}\(.*?^endmodule\n?", text)
    if not m:
        raise SystemExit(f"netlist.py: no module {name} to replace by a stub")
    return text[:m.start()] + x_stub(m[0], name) + text[m.end():]


def rtl_wrapper(text, module, name, value):
    """MODULE_<name><value> with the ports of its netlist, holding the RTL of MODULE at name = value."""
    ports = top_ports(text, module)
    plain_modules.add(f"{module}_{name}{value}")
    lines = [f"module {module}_{name}{value}({', '.join(n for _, _, n in ports)});"]
    lines += [f"  {d} {rng + ' ' if rng else ''}{n};" for d, rng, n in ports]
    conn = ", ".join(f".{n}({n})" for _, _, n in ports)
    lines += [f"  {module} #(.{name}({value})) u_rtl ({conn});", "endmodule", ""]
    return "\n".join(lines)


def rtl_dispatch(module, rtl_text, netlists, name):
    """MODULE with its RTL header, taking the netlist for the values of NAME in netlists.

    Every other value runs the RTL, renamed MODULE_rtl.
    """
    head = re.search(rf"(?ms)^module\s+{module}\b.*?\);\s*$", rtl_text)
    if not head:
        raise SystemExit(f"netlist.py: no header of module {module} in its RTL")
    ports = re.findall(r"^\s*(?:input|output)\s+[^;]*?(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*(?://.*)?$",
                       head[0], re.M)
    conn = ", ".join(f".{n}({n})" for n in ports)
    lines = [head[0], ""]
    for i, value in enumerate(sorted(netlists, key=int)):
        lines.append(f"  {'if' if i == 0 else 'else if'} ({name} == {value}) begin : g_netlist_{value}")
        lines.append(f"    {module}_{name}{value} u_gates ({conn});")
        lines.append("  end")
    lines += [f"  else begin : g_rtl", f"    {module}_rtl #(.{name}({name})) u_rtl ({conn});", "  end",
              "endmodule", ""]
    return "\n".join(lines)


def slice_text(glue, parallel):
    """The netlists of the slices that GLUE instantiates, to go under it."""
    parts, copies = [], {}
    for key, path in slices.items():
        if not Path(path).exists():
            raise SystemExit(f"netlist.py: no netlist of the slice {key} ({path})")
        module, _, given = key.partition("@")
        text = Path(path).read_text()
        if given:
            name, _, value = given.partition("=")
            if module not in PARAM_SLICES or PARAM_SLICES[module]["parameter"] != name:
                raise SystemExit(f"netlist.py: {key} is not a slice of PARAM_SLICES")
            if module in rtl_modules:
                copies.setdefault(module, {})[value] = rtl_wrapper(text, module, name, value)
            else:
                copies.setdefault(module, {})[value] = rename_modules(text, f"_{name}{value}")
            continue
        parts.append(slot_slice(module, text, parallel) if module in SLOT_SLICES else text)
    text = "\n".join(parts)

    for module, netlists in copies.items():
        shape = PARAM_SLICES[module]
        if re.search(rf"^\s*{module}\s", glue, re.M):
            raise SystemExit(f"netlist.py: {module} must be below another slice")

        def instance(m):
            index = re.search(shape["instance"], m[3])
            value = str(int(index[1]) + shape["offset"]) if index else None
            if value not in netlists:
                raise SystemExit(f"netlist.py: no netlist of {module} for instance {m[3]}")
            return f"{m[1]}{module}_{shape['parameter']}{value}{m[2]}{m[3]}"

        text = re.sub(rf"^(\s*){module}(\s+)(\S+)", instance, text, flags=re.M)
        text += "\n" + "\n".join(netlists.values())
        if module in stubs:
            for value in netlists:
                text = stub_module(text, f"{module}_{shape['parameter']}{value}")

    for key in slices:
        module = key.partition("@")[0]
        if not re.search(rf"^\s*{module}(_\w+)?\s", glue + text, re.M):
            raise SystemExit(f"netlist.py: the netlist has no instance of the slice {module}")
    for module in stubs - set(copies):
        text = stub_module(text, module)

    # Modules left without an instance by a stub would be elaborated as roots
    while True:
        unused = [m for m in re.findall(r"^module (\w+)\(", text, re.M)
                  if not re.search(rf"^\s*{m}\s", glue + text, re.M)]
        if not unused:
            return text
        for m in unused:
            text = re.sub(rf"(?ms)^(?:\(\*[^\n]*\*\)\n)*module {m}\(.*?^endmodule\n?", "", text)


def load(netlist, unit, parallel, cell_dir):
    """The unit's netlist with its slices, cells as functions with --assign, blocks with --hier."""
    glue = Path(netlist).read_text()
    text = glue + "\n" + slice_text(glue, parallel) if slices else glue
    if options["assign"]:
        text = cells_as_assigns(text, cell_dir)
    return hier_blocks(text, unit)


def hier_blocks(text, unit=None):
    """Every module of text but UNIT and the RTL wrappers marked as a Verilator hierarchical block.

    Verilator otherwise flattens the whole netlist into one model, and the
    conversion of mrd_fe (346,175 cells) was stopped by the 4 GB memory
    group.  As blocks, each module is converted once however often it is
    instantiated.
    """
    if not options["hier"]:
        return text
    kept = [re.escape(m) + r"\(" for m in sorted(plain_modules) + ([unit] if unit else [])]
    skip = f"(?!{'|'.join(kept)})" if kept else ""
    return re.sub(rf"^(module {skip}\w+\(.*?\);\n)", r"\1  /*verilator hier_block*/\n", text,
                  flags=re.M | re.S)


def cell_functions(cell_dir):
    """Output expressions of the ASAP7 combinational cells, and the plain flops.

    The models are networks of and, or, not and buf primitives, which we
    fold into one expression per output.  Of the flops, only the rising-edge
    DFFHQx4 with its Q buffered from the state is taken.
    """
    functions, flops = {}, set()
    for path in sorted(Path(cell_dir).glob("*RVT*.v")):
        for part in re.split(r"(?m)^(?=module )", path.read_text()):
            m = re.match(r"module (\w+)\s*\(", part)
            if not m:
                continue
            name = m[1]
            body = re.sub(r"(?s)\bspecify\b.*?\bendspecify\b", "", part)
            if "altos_" in body:
                if re.match(r"DFFHQx\d", name) and re.search(r"^\s*buf\s*\(Q,", body, re.M):
                    flops.add(name)
                continue
            outputs = [w for d in re.findall(r"^\s*output\s+([^;]+);", body, re.M) for w in re.split(r"\s*,\s*", d.strip())]
            gates = {}
            for kind, args in re.findall(r"^\s*(and|or|not|buf)\s*\(([^;]*)\)\s*;", body, re.M):
                words = [a.strip() for a in args.split(",")]
                gates[words[0]] = (kind, words[1:])

            def fold(net, depth=0):
                if net not in gates or depth > 50:
                    return net
                kind, ins = gates[net]
                terms = [fold(i, depth + 1) for i in ins]
                if kind == "not":
                    return f"~{terms[0]}"
                if kind == "buf":
                    return terms[0]
                return "(" + (" & " if kind == "and" else " | ").join(terms) + ")"

            if outputs and all(o in gates for o in outputs):
                functions[name] = {o: fold(o) for o in outputs}
    return functions, flops


def cells_as_assigns(text, cell_dir):
    """Every cell instance of text written as assignments and flops.

    With the 80,301-cell mrd_eq_mac slot as cell instances, the Verilator
    run that plans the hierarchical blocks of mrd_eq was stopped by the 4 GB
    memory group at 3.8 GB.  Each instance becomes the expression of its
    cell model, and each flop an always block with a non-blocking
    assignment as in cells().
    """
    functions, flops = cell_functions(cell_dir)
    count = [0]

    def replace(m):
        cell, pins = m[1], dict(re.findall(r"^\s*\.(\w+)\((.*)\),?\s*$", m[3], re.M))
        if cell in flops:
            count[0] += 1
            reg = f"cell_q_{count[0]}"
            return (f"  reg {reg};\n  always @(posedge {pins['CLK']}) {reg} <= {pins['D']};\n"
                    f"  assign {pins['Q']} = {reg};\n")
        if cell not in functions:
            raise SystemExit(f"netlist.py: no function of cell {cell} for --assign")
        lines = []
        for out, expr in functions[cell].items():
            if not pins.get(out, "").strip():
                continue
            term = re.sub(r"\b[A-Za-z_]\w*\b", lambda w: f"({pins[w[0]]})" if w[0] in pins else w[0], expr)
            lines.append(f"  assign {pins[out]} = {term};\n")
        return "".join(lines)

    return re.sub(r"^(?:\s*\(\*[^\n]*\*\)\n)?\s*(\w+_ASAP7_75t_[RLS]L?)\s+(\S+)\s*\((.*?)\n\s*\);\n",
                  replace, text, flags=re.M | re.S)


def macro_models(text):
    """Models of the ASAP7 RAM macros that the netlist instantiates.

    The platform's own models have one port only and OR each write into the
    word, so we model the macros as the RAM wrappers expect them
    (doc/test_plan.rst, macro branch): a write replaces the word (fakeregfile
    under its mask), and the read word is valid only in the cycle after a
    read and unknown in every other cycle.
    """
    models = []
    for kind, depth, width in sorted(set(re.findall(r"^\s*(fakeram7?|fakeregfile)_(\d+)x(\d+)\s", text, re.M))):
        name, depth, width = f"{kind}_{depth}x{width}", int(depth), int(width)
        abits = max(1, (depth - 1).bit_length())
        if kind == "fakeregfile":
            models.append(f"""module {name} (rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk, ren_in, wclk, wen_in;
  input [{abits - 1}:0] raddr_in, waddr_in;
  input [{width - 1}:0] wdata_in, wmask_in;
  output [{width - 1}:0] rdata_out;
  reg [{width - 1}:0] mem [0:{depth - 1}];
  reg [{width - 1}:0] word_r;
  reg valid_r;
  always @(posedge wclk) if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  always @(posedge rclk) begin
    valid_r <= ren_in;
    if (ren_in) word_r <= mem[raddr_in];
  end
  assign rdata_out = valid_r ? word_r : {{{width}{{1'bx}}}};
endmodule
""")
        else:
            models.append(f"""module {name} (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [{abits - 1}:0] addr_in;
  input [{width - 1}:0] wd_in;
  output [{width - 1}:0] rd_out;
  reg [{width - 1}:0] mem [0:{depth - 1}];
  reg [{width - 1}:0] word_r;
  reg valid_r;
  always @(posedge clk) begin
    valid_r <= ce_in && !we_in;
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) word_r <= mem[addr_in];
  end
  assign rd_out = valid_r ? word_r : {{{width}{{1'bx}}}};
endmodule
""")
    return "\n".join(models)


def probe_lines(unit, netlist):
    """The probes of dv/netlist for the nets inside UNIT that its testbench reads.

    A NETLIST without ASAP7 cells is the RTL as slang reads it (make
    netlist-read).  It keeps whole words under flattened names, so it takes
    <unit>_probes_read.vh, while the gate netlist splits them into bits and
    takes <unit>_probes.vh.  We look at the file itself, because --assign
    leaves no cell instance in the loaded text.
    """
    read = not re.search(r"^\s*\w+_ASAP7_75t_[RLS]L?\s", Path(netlist).read_text(), re.M)
    gates = ROOT / "dv/netlist" / f"{unit}_probes.vh"
    probes = ROOT / "dv/netlist" / f"{unit}_probes_read.vh" if read else gates
    if not probes.exists():
        if read and gates.exists():
            raise SystemExit(f"netlist.py: {unit} has probes for its gate netlist only, none in {probes}")
        return []
    return ["", probes.read_text().rstrip()]


def wrap(netlist, unit, parallel, cell_dir, out):
    """The netlist with its top renamed, under a wrapper that takes the testbench's PARALLEL."""
    text = load(netlist, unit, parallel, cell_dir)
    ports = top_ports(text, unit)
    text, n = re.subn(rf"^module {unit}\(", f"module {unit}_gates(", text, flags=re.M)
    if n != 1:
        raise SystemExit(f"netlist.py: expected one module {unit}, found {n}")
    lines = [f"module {unit} #(", f"    parameter int PARALLEL = {parallel}", ") ("]
    lines += [f"    {d} wire {rng + ' ' if rng else ''}{name}{',' if i < len(ports) - 1 else ''}"
              for i, (d, rng, name) in enumerate(ports)]
    lines += [");", f"  {unit}_gates u_gates (.*);", "",
              "  initial begin",
              f"    if (PARALLEL != {parallel}) $fatal(1, \"{unit} netlist is synthesized at PARALLEL "
              f"{parallel}, not %0d\", PARALLEL);",
              "  end"]
    if any(name == "i_clk" for _, _, name in ports):
        lines += ["", "  // Clock count for the results",
                  "  longint unsigned netlist_cycles = 0;",
                  "  always @(posedge i_clk) netlist_cycles <= netlist_cycles + 1;",
                  f"  final $display(\"{unit} netlist: %0d clock cycles\", netlist_cycles);"]
    lines += probe_lines(unit, netlist)
    lines += ["endmodule", ""]
    write(out, text + "\n" + "\n".join(lines) + macro_models(text))


def cells(cell_dir, out):
    """The ASAP7 cell models for Verilator, which ignores timing checks.

    The sequential models take D, CLK and the rest through the delayed_* nets
    that $setuphold drives, so without timing checks those nets are left
    undriven.  Each is tied to its pin here and the specify blocks are dropped.

    Verilator runs the flip-flop primitive altos_dff as blocking assignments
    in one clocked block, so where flops feed each other (a counter, an
    accumulator) one of them can take the value of this edge instead of the
    last.  Each altos_dff is therefore replaced by a flop with a
    non-blocking assignment.  Icarus (netlist-x) keeps the primitives.
    """
    text = []
    for path in sorted(Path(cell_dir).glob("*RVT*.v")) + [Path(cell_dir) / "empty.v"]:
        src = path.read_text()
        parts = re.split(r"(?m)^(?=module )", src)
        for i, part in enumerate(parts):
            if not part.startswith("module "):
                continue
            delayed = sorted(set(re.findall(r"\bdelayed_(\w+)", part)))
            part = re.sub(r"(?s)\bspecify\b.*?\bendspecify\b", "", part)
            part = re.sub(r"(?m)^\s*altos_dff_err\s*\([^;]*\);\n", "", part)
            part = re.sub(r"(?m)^(\s*)altos_dff\s*\(\s*(\w+)\s*,\s*\w+\s*,\s*(\w+)\s*,\s*(\w+)\s*,\s*\w+\s*\);",
                          lambda m: f"{m[1]}reg {m[2]}_r;\n{m[1]}always @(posedge {m[3]}) {m[2]}_r <= {m[4]};\n"
                                    f"{m[1]}assign {m[2]} = {m[2]}_r;", part)
            ties = "".join(f"  assign delayed_{pin} = {pin};\n" for pin in delayed)
            parts[i] = part.replace("endmodule", ties + "endmodule", 1)
        text.append(f"// {path.name}\n" + "".join(parts))
    write(out, "\n".join(text))


def expand(flist):
    """Words of a Verilator file list, -f lists expanded, comments dropped."""
    words = []
    tokens = re.sub(r"//.*", "", (ROOT / flist).read_text()).split()
    i = 0
    while i < len(tokens):
        if tokens[i] in ("-f", "-F"):
            words += expand(tokens[i + 1])
            i += 2
            continue
        words.append(tokens[i])
        i += 1
    return words


def tb_flist(source, netlist, cell_files, out):
    """The testbench's file list with the RTL modules replaced by the netlist.

    Packages stay, since the testbench and the wrapper's ports use their types.
    """
    words = []
    for w in expand(source):
        path = ROOT / w
        if w.startswith("rtl/") and w.endswith(".sv"):
            defined = set(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
            if defined and not defined <= rtl_modules:
                continue
        words.append(str(path) if path.exists() else w)
    words += [str(Path(f).resolve()) for f in cell_files] + [str(Path(netlist).resolve())]
    write(out, "\n".join(words) + "\n")


def pick(unit, parallel, name):
    """The list row to run: TEST, or the unit's first test at PARALLEL."""
    for raw in (ROOT / "dv/tests/list").read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if len(words) < 4 or words[3] != str(parallel):
            continue
        # A named test may be of a module inside the unit, such as tb_mrd_ted_loop
        if (name and words[0] == name) or (not name and words[1] == f"tb_{unit}"):
            return words
    raise SystemExit(f"netlist.py: no test of tb_{unit} at {parallel} in dv/tests/list"
                     + (f" named {name}" if name else ""))


def test(netlist, unit, parallel, cell_dir, out_dir, name=""):
    out = Path(out_dir).resolve()
    out.mkdir(parents=True, exist_ok=True)
    chosen = pick(unit, parallel, name)
    if only_modules:
        return only(cell_dir, out, chosen)
    wrap(netlist, unit, parallel, cell_dir, out / "gates.v")
    cells(cell_dir, out / "cells.v")
    tb_flist(chosen[2], out / "gates.v", [out / "cells.v"], out / "tb.f")
    write(out / "list", " ".join([f"netlist_{chosen[0]}", chosen[1], str(out / "tb.f"), *chosen[3:]]) + "\n")


def only(cell_dir, out, chosen):
    """The unit's RTL with only the slices of --only taken from their netlists.

    A slice of PARAM_SLICES gets a dispatcher in place of its RTL module, which
    instantiates the netlist for each synthesized value and the RTL otherwise.
    """
    words = expand(chosen[2])
    rtl = {w: (ROOT / w).read_text() for w in words if w.startswith("rtl/") and w.endswith(".sv")}
    copies, parts = {}, []
    for module in sorted(only_modules):
        if module not in PARAM_SLICES:
            raise SystemExit(f"netlist.py: --only takes a slice of PARAM_SLICES, not {module}")
        name = PARAM_SLICES[module]["parameter"]
        netlists = {}
        for key, path in slices.items():
            base, _, given = key.partition("@")
            if base == module and given:
                netlists[given.partition("=")[2]] = rename_modules(Path(path).read_text(), f"_{given.replace('=', '')}")
        if not netlists:
            raise SystemExit(f"netlist.py: no netlist of {module} among the slices")
        text = "\n".join(netlists.values())
        if options["assign"]:
            text = cells_as_assigns(text, cell_dir)
        text = hier_blocks(text)

        # Slice RTL renamed, the dispatcher in its place
        for w, rtl_text in rtl.items():
            if not re.search(rf"^\s*module\s+{module}\b", rtl_text, re.M):
                continue
            copy = out / f"{module}_rtl.sv"
            write(copy, re.sub(rf"^(\s*)module\s+{module}\b", rf"\1module {module}_rtl", rtl_text, count=1,
                               flags=re.M))
            parts.append(text + "\n" + rtl_dispatch(module, rtl_text, netlists, name))
            copies.setdefault(w, []).append(str(copy))

    flist = []
    for w in words:
        path = ROOT / w
        flist += copies.get(w) or [str(path) if path.exists() else w]
    write(out / "gates.v", "\n".join(parts))
    cells(cell_dir, out / "cells.v")
    write(out / "tb.f", "\n".join(flist + [str(out / "cells.v"), str(out / "gates.v")]) + "\n")
    write(out / "list", " ".join([f"netlist_{chosen[0]}", chosen[1], str(out / "tb.f"), *chosen[3:]]) + "\n")


def compare(netlist, unit, parallel, cell_dir, out_dir, name=""):
    if only_modules:
        raise SystemExit("netlist.py: --only is for test, compare runs the whole RTL beside the netlist")
    out = Path(out_dir).resolve()
    out.mkdir(parents=True, exist_ok=True)
    chosen = pick(unit, parallel, name)
    text = load(netlist, unit, parallel, cell_dir)
    ports = top_ports(text, unit)

    # Every netlist module gets a suffix, so that the RTL modules of the same name stay
    text = rename_modules(text, "_gates")

    # The RTL top under another name, so that the wrapper can take its place
    words, rtl_top = [], None
    for w in expand(chosen[2]):
        path = ROOT / w
        if w.startswith("rtl/") and w.endswith(".sv") and re.search(rf"^\s*module\s+{unit}\b", path.read_text(), re.M):
            rtl_top = out / f"{unit}_rtl.sv"
            write(rtl_top, re.sub(rf"^(\s*)module\s+{unit}\b", rf"\1module {unit}_rtl", path.read_text(),
                                      count=1, flags=re.M))
            words.append(str(rtl_top))
            continue
        words.append(str(path) if path.exists() else w)
    if not rtl_top:
        raise SystemExit(f"netlist.py: no RTL file of {unit} in {chosen[2]}")

    inputs = [n for d, _, n in ports if d == "input"]
    outputs = [(n, rng) for d, rng, n in ports if d == "output"]
    lines = [f"module {unit} #(", f"    parameter int PARALLEL = {parallel}", ") ("]
    lines += [f"    {d} wire {rng + ' ' if rng else ''}{n}{',' if i < len(ports) - 1 else ''}"
              for i, (d, rng, n) in enumerate(ports)]
    lines += [");", f"  {unit}_rtl #(.PARALLEL(PARALLEL)) u_rtl (.*);", ""]
    lines += [f"  wire {rng + ' ' if rng else ''}gates_{n};" for n, rng in outputs]
    lines += [f"  {unit}_gates u_gates ("]
    conn = [f"      .{n}({n})" for n in inputs] + [f"      .{n}(gates_{n})" for n, _ in outputs]
    lines += [c + ("," if i < len(conn) - 1 else "") for i, c in enumerate(conn)]
    resets = " || ".join(f"!{n}" for n in inputs if n in ("i_rst_n", "i_preset_n")) or "1'b0"
    control = set(control_outputs(unit))
    held = held_outputs(unit)
    names = {n for _, _, n in ports}
    for n, strobe in held.items():
        if n not in names or strobe not in names:
            raise SystemExit(f"netlist.py: {unit} has no port {n} or {strobe} ({HELD})")
    lines += ["  );", "", "  // Outputs compared at each falling edge out of reset",
              "  longint unsigned cycle = 0;",
              "  bit in_reset = 1'b1;",
              f"  int unsigned differ[{len(outputs)}];",
              f"  int unsigned undefined[{len(outputs)}];",
              f"  bit armed[{len(outputs)}];",
              "  always @(posedge i_clk) begin",
              "    cycle <= cycle + 1;",
              f"    in_reset <= {resets};",
              "  end",
              "  always @(negedge i_clk) if (!in_reset) begin"]
    for k, (n, _) in enumerate(outputs):
        if n in held:
            lines += [f"    if ({held[n]} === 1'b1) armed[{k}] = 1'b1;",
                      f"    if ({n} !== gates_{n} && !armed[{k}]) undefined[{k}]++;",
                      f"    else if ({n} !== gates_{n}) begin"]
        else:
            lines += [f"    if ({n} !== gates_{n}) begin"]
        lines += [f"      if (differ[{k}] < 5) $display(\"compare cycle %0d: {n} RTL %h netlist %h\", cycle, {n}, gates_{n});",
                  f"      differ[{k}]++;", "    end"]
    lines += ["  end"]
    lines += probe_lines(unit, netlist)
    lines += ["", "  final begin", "    int unsigned total = 0;", "    int unsigned control = 0;"]
    for k, (n, _) in enumerate(outputs):
        kind = "control" if n in control else f"held from {held[n]}" if n in held else "data"
        lines += [f"    if (differ[{k}] != 0) $display(\"compare: {n} ({kind}) differs in %0d cycles\", differ[{k}]);",
                  f"    total += differ[{k}];"]
        if n in held:
            lines += [f"    $display(\"compare: {n} before the first {held[n]}: %0d cycles differ (undefined)\", undefined[{k}]);"]
        if n in control or n in held:
            lines += [f"    control += differ[{k}];"]
    lines += [f"    $display(\"compare: {unit} netlist and RTL over %0d cycles, %0d output samples differ, %0d of them control or held\",",
              "             cycle, total, control);",
              "    if (control != 0) $display(\"TEST FAILED: a control or held output of the netlist differs from the RTL\");",
              "  end", "endmodule", ""]
    write(out / "gates.v", text + "\n" + "\n".join(lines) + macro_models(text))
    cells(cell_dir, out / "cells.v")
    words += [str(out / "cells.v"), str(out / "gates.v")]
    write(out / "tb.f", "\n".join(words) + "\n")
    write(out / "list", " ".join([f"compare_{chosen[0]}", chosen[1], str(out / "tb.f"), *chosen[3:]]) + "\n")


def control_outputs(unit):
    """Outputs listed for UNIT; an indented line continues the unit above it."""
    table, current = {}, None
    for raw in CONTROL.read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        if not raw[0].isspace():
            current = words.pop(0)
            table[current] = []
        table[current] += words
    if unit not in table:
        raise SystemExit(f"netlist.py: {unit} is not in {CONTROL}")
    return table[unit]


def held_outputs(unit):
    """Output and its strobe for each held output of UNIT."""
    held = {}
    for raw in HELD.read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if len(words) == 3 and words[0] == unit:
            held[words[1]] = words[2]
        elif words and len(words) != 3:
            raise SystemExit(f"netlist.py: unparsed line in {HELD}: {raw}")
    return held


def xtb(netlist, unit, parallel, out):
    """Icarus testbench: reset from X with idle inputs, then every control output must be 0 or 1."""
    glue = Path(netlist).read_text()
    below = slice_text(glue, parallel) if slices else ""
    text = glue + "\n" + below
    ports = top_ports(text, unit)
    names = {name for _, _, name in ports}
    outputs = [name for d, _, name in ports if d == "output"]
    control = control_outputs(unit)
    unknown = [p for p in control if p not in names]
    if unknown:
        raise SystemExit(f"netlist.py: {unit} has no port {', '.join(unknown)}")
    resets = [name for _, _, name in ports if name in ("i_rst_n", "i_preset_n")]
    if "i_clk" not in names or "i_rst_n" not in names:
        raise SystemExit(f"netlist.py: {unit} has no i_clk or i_rst_n")
    lines = ["`timescale 1ns / 1ps", "module tb_netlist_x;"]
    for d, rng, name in ports:
        lines.append(f"  {'reg' if d == 'input' else 'wire'} {rng + ' ' if rng else ''}{name};")
    lines += ["", f"  {unit} dut ("]
    lines += [f"      .{name}({name}){',' if i < len(ports) - 1 else ''}" for i, (_, _, name) in enumerate(ports)]
    lines += ["  );", "", "  always #1 i_clk = ~i_clk;", "",
              "  integer cycle, errors;", "  initial errors = 0;", ""]
    lines += ["  task check;", "    begin"]
    for name in control:
        lines += [f"      if (^{name} === 1'bx) begin",
                  f"        if (errors < 50) $display(\"cycle %0d: {name} = %b\", cycle, {name});",
                  "        errors = errors + 1;", "      end"]
    lines += ["    end", "  endtask", ""]
    inputs = [name for d, _, name in ports if d == "input" and name != "i_clk"]
    lines += ["  initial begin", "    i_clk = 1'b0;"]
    lines += [f"    {name} = 0;" for name in inputs]
    lines += [f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) @(negedge i_clk);",
              "    check;"]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [f"    for (cycle = {RESET_CYCLES}; cycle < {RESET_CYCLES + CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge i_clk);", "      check;", "    end",
              f"    $display(\"{unit} netlist at PARALLEL {parallel}: {len(control)} control outputs "
              f"checked in the last reset cycle and {CHECK_CYCLES} cycles after it\");",
              f"    $display(\"not checked (data): {' '.join(o for o in outputs if o not in control) or 'none'}\");",
              "    if (errors == 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED: %0d unknown control output samples\", errors);",
              "    $finish;", "  end", "endmodule", ""]
    # The unit's own netlist is compiled beside this file, its slices only here
    write(out, "\n".join(lines) + below + macro_models(text))


def main(argv):
    argv = list(argv)
    while "--slice" in argv:
        i = argv.index("--slice")
        module, _, path = argv[i + 1].rpartition("=")
        slices[module] = path
        del argv[i:i + 2]
    while "--stub" in argv:
        i = argv.index("--stub")
        stubs.add(argv[i + 1])
        del argv[i:i + 2]
    for flag, target in (("--rtl", rtl_modules), ("--only", only_modules)):
        while flag in argv:
            i = argv.index(flag)
            target.add(argv[i + 1])
            del argv[i:i + 2]
    if "--hier" in argv:
        options["hier"] = True
        argv.remove("--hier")
    if "--assign" in argv:
        options["assign"] = True
        argv.remove("--assign")
    commands = {"test": (test, (5, 6)), "xtb": (xtb, (4,)), "compare": (compare, (5, 6))}
    if len(argv) < 2 or argv[1] not in commands or len(argv) - 2 not in commands[argv[1]][1]:
        raise SystemExit(__doc__)
    commands[argv[1]][0](*argv[2:])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
