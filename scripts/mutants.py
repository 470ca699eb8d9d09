#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw, run, prove and relocate one-line RTL faults
# ============================================================================
"""Deliberate test bugs: each row of the mutant table is one planted fault.

draw      adds rows to the table (lines drawn with shuf, fault from a fixed list)
run       applies each row whose unit has joined to a copy and runs its check
          (--drawn for the drawn rows only, as in CI, --list to list them only)
prove     runs the equivalence proof of one proved row
relocate  moves rows whose text has moved and drops rows whose line is gone
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import memory_budget

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
JOINED = ROOT / "dv" / "mutants" / "joined.txt"
PROOF_DIR = ROOT / "dv" / "mutants" / "proofs"
FIELDS = ["id", "unit", "kind", "origin", "file", "line", "old", "new", "test", "waiver", "note"]
KNOWN = ROOT / "dv" / "known_issues.txt"
RESULTS = ROOT / "build" / "mutants" / "results.tsv"
TOTAL = 30
MAX_WAIVERS = 2
SEED_TEXT = "dubreka-cjt mutant draw"
COPY_ITEMS = ("rtl", "dv", "scripts", "Makefile")
# Memory share in GB of one proof or property check. The largest proof, row
# 31 with its default-build variants, peaked at 0.64 GB. The unit builds of
# the copies take the shares that the Makefile gives them.
MEMORY_PROOF = 0.8

# ----------------------------------------------------------------------------
# Units, their RTL folders and the test that must catch their faults
# ----------------------------------------------------------------------------
UNITS = {
    "link_rx": ("rtl/link_rx", "unit-link_rx"),
    "tower_cal": ("rtl/tower_cal", "unit-tower_cal"),
    "tower_stream": ("rtl/tower_stream", "unit-tower_cal"),
    "esums": ("rtl/esums", "unit-esums"),
    "jet": ("rtl/jet", "unit-jet"),
    "pileup": ("rtl/pileup", "unit-jet"),
    "egamma": ("rtl/egamma", "unit-egamma"),
    "sorter": ("rtl/sorter", "unit-sorter"),
    "out_fmt": ("rtl/out_fmt", "unit-out_fmt"),
    "readout": ("rtl/readout", "unit-readout"),
    "ctrl": ("rtl/ctrl", "unit-ctrl"),
    "spy": ("rtl/spy", "unit-spy"),
}

# ----------------------------------------------------------------------------
# Equivalence proofs (test column "prove-<id>")
# ----------------------------------------------------------------------------
# Each proof reads the original and the mutated module, cuts RAMs (and the
# modules named in cut) into shared miter ports, and makes every register an
# output. The miter asserts that all outputs agree from reset on, and
# k-induction proves it for every input sequence. An output or register named
# in mask is compared through its expression (RAW is its value), which gates
# it with the condition under which it is used. A mask may use a register that
# shim adds around the module. Parameters override those of top, and a proof
# with variants must pass in each of them (run leaves out the manual ones).
SMALL = ["DBK_CORE_ETA=4", "DBK_CORE_PHI=8", "DBK_JET_WINDOW=7", "DBK_NUM_OBJECTS=8"]
READ_EN_Q = ["reg read_en_q;",
             "always @(posedge clk_i or negedge rst_ni)",
             "  if (!rst_ni) read_en_q <= 1'b0; else read_en_q <= read_en_i;"]
PROOFS = {
    "18": {"top": "dbk_lane_rx", "files": ["rtl/link_rx/link_rx.f"], "defines": [],
           "shim": READ_EN_Q, "wrapper": "strict.sv",
           "mask": {"rdata_o": "read_en_q ? RAW : 0", "side_sel_q": "read_en_q ? RAW : 0"}},
    "24": {"top": "dbk_spy", "files": ["rtl/spy/spy.f"], "defines": SMALL,
           "wrapper": "strict.sv", "mask": {"pb_base_q": "pb_running_q ? RAW : 0"}},
    "25": {"top": "dbk_spy", "files": ["rtl/spy/spy.f"], "defines": SMALL,
           "wrapper": "spy_playback.sv", "depth": 4,
           "mask": {"pb_bcn_high_q": "(pb_active_q && pb_word_q == 4) ? RAW : 0"}},
    "23": {"top": "dbk_link_rx_regs", "files": ["rtl/link_rx/link_rx.f"], "defines": [],
           "wrapper": "strict.sv"},
    "27": {"top": "dbk_spy", "files": ["rtl/spy/spy.f"], "defines": SMALL,
           "wrapper": "strict.sv"},
    "63": {"top": "dbk_jet_seed", "files": ["rtl/pileup/pileup.f", "rtl/jet/jet.f"],
           "defines": SMALL, "wrapper": "strict.sv"},
    # A fault of an elaboration function, proved for both sorters of dbk_top.
    # The default build takes two minutes, so run proves it at the small build
    # only and prove adds the default build.
    "31": {"top": "dbk_sorter", "files": ["rtl/sorter/sorter.f"], "wrapper": "strict.sv",
           "variants": [
               {"name": "eg_small", "defines": SMALL},
               {"name": "jet_small", "defines": SMALL,
                "parameters": {"BATCH": "dbk_pkg::JET_BATCH"}},
               {"name": "eg_default", "defines": [], "manual": True},
               {"name": "jet_default", "defines": [], "manual": True,
                "parameters": {"BATCH": "dbk_pkg::JET_BATCH"}},
           ]},
    # Tau layer only, where the hadronic fraction is read by nothing
    "85": {"top": "dbk_egamma", "files": ["rtl/egamma/egamma.f"], "defines": SMALL,
           "parameters": {"LAYER": "dbk_egamma_pkg::EG_LAYER_TOTAL"}, "wrapper": "strict.sv"},
    "87": {"top": "dbk_out_fmt", "files": ["rtl/out_fmt/out_fmt.f"], "defines": SMALL,
           "wrapper": "strict.sv"},
    "88": {"top": "dbk_out_fmt", "files": ["rtl/out_fmt/out_fmt.f"], "defines": SMALL,
           "wrapper": "out_fmt_flags.sv"},
    # The APB half passes word addresses only
    "93": {"top": "dbk_reg_master", "files": ["rtl/ctrl/ctrl.f"], "defines": [],
           "wrapper": "reg_master_aligned.sv"},
    # The copies differ by a rotation of the frame slots, so a miter of its own
    # relates them instead of matching registers
    "5": {"miter": "lane_rx_rotation.sv", "module": "dbk_lane_rx",
          "files": ["rtl/link_rx/link_rx.f"], "depth": 3},
}
PROOF_DEPTH = 3

# ----------------------------------------------------------------------------
# Property checks from the specification (test column "check-<name>")
# ----------------------------------------------------------------------------
# A check is an sby task run on the mutated copy. It must pass on the design.
CHECKS = {
    "lane_enable1": "dv/mutants/checks/lane_enable1.sby",
}

# ----------------------------------------------------------------------------
# Fault operators, tried in this order from a drawn start
# ----------------------------------------------------------------------------
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0\b", "'1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "|"),
    (r"(?<![&|])&(?![&|])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|enable|count|lock|busy|full|empty|"
    r"first|last|commit|pending|toggle|ptr|slot")
# Reset conditions, the bodies of reset branches, functions, tasks and
# checker text are not drawn
NOT_LOGIC = re.compile(
    r"DBK_ASSERT|DBK_COVER|\$stable|\$past|\$rose|\$fell|\|->|\|=>|"
    r"\bfunction\b|\btask\b|!rst_n|rst_ni\)|\bgenvar\b")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_ni?\s*\)")
# A drawn line assigns, selects or decides something
LOGIC_LINE = re.compile(r"(<=|[^=!<>]=[^=])|\bif\s*\(|\bassign\b|\?")
SKIP_LINE = re.compile(
    r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|"
    r"output|logic|end\b|begin\b|else\s*begin\s*$|\)|\(|assert|cover|\w+\s*:\s*assert)")
BLOCK = re.compile(r"\b(begin|end)\b")


def reset_branch_lines(text):
    """Line numbers inside the body of an if (!rst_ni) branch."""
    inside = set()
    depth = None
    for number, line in enumerate(text, start=1):
        code = line.split("//")[0]
        if depth is None:
            match = RESET_BRANCH.search(code)
            if not match:
                continue
            rest = code[match.end():]
            if not BLOCK.search(rest):
                # Single statement on the next line
                inside.add(number + 1)
                continue
            depth = 0
            code = rest
        else:
            inside.add(number)
        for token in BLOCK.findall(code):
            depth += 1 if token == "begin" else -1
            if depth == 0:
                depth = None
                break
    return inside


def candidate_lines(unit):
    folder, _ = UNITS[unit]
    rows = []
    for path in sorted((ROOT / folder).glob("*.sv")):
        text = path.read_text().splitlines()
        if any("generated" in line.lower() for line in text[:4]):
            continue
        in_reset = reset_branch_lines(text)
        inside_assert = False
        for number, line in enumerate(text, start=1):
            if "ifndef SYNTHESIS" in line:
                inside_assert = True
            if inside_assert:
                if "endif" in line:
                    inside_assert = False
                continue
            if number in in_reset:
                continue
            if SKIP_LINE.match(line) or NOT_LOGIC.search(line):
                continue
            if not LOGIC_LINE.search(line):
                continue
            if not any(re.search(pattern, line) for pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            rows.append((str(path.relative_to(ROOT)), number, line, kind))
    return rows


def shuf(items, count, salt):
    if not items:
        return []
    source = ROOT / "build" / "mutants" / "seed.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((SEED_TEXT + salt).encode() * 4096)
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def mutate(line, start):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, line)
        if match:
            return line[:match.start()] + replacement + line[match.end():]
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    for row in rows:
        for field in FIELDS:
            row[field] = row.get(field) or ""
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults planted in copies of the\n")
        handle.write("# design to show that the named test catches them. Never in the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


# ----------------------------------------------------------------------------
# Relocation: a row follows its old text when other edits move it
# ----------------------------------------------------------------------------
def locate(row, root=None):
    """Return (index, message). index is None when the line is gone."""
    path = (root or ROOT) / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index, ""
    found = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
    if not found:
        return None, "line gone"
    if len(found) == 1:
        return found[0], f"moved from line {row['line']} to {found[0] + 1}"
    nearest = min(found, key=lambda number: (abs(number - index), number))
    return nearest, (f"text stands {len(found)} times, nearest to line {row['line']} "
                     f"taken (line {nearest + 1})")


def relocate(args):
    rows = read_table()
    kept = []
    for row in rows:
        index, message = locate(row)
        if index is None:
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {message}, row leaves the table")
            continue
        if message:
            print(f"mutant {row['id']:>3} {row['file']}: {message}")
            row["line"] = str(index + 1)
        kept.append(row)
    write_table(kept)
    print(f"table has {len(kept)} rows")
    return 0


# ----------------------------------------------------------------------------
# draw
# ----------------------------------------------------------------------------
HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(base):
    """Lines of the tree that were added or changed since the base commit."""
    result = subprocess.run(["git", "-C", str(ROOT), "diff", "--unified=0", "--no-color",
                             "--no-renames", base, "--", "rtl"],
                            capture_output=True, text=True, check=True)
    lines = set()
    path = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
            continue
        match = HUNK.match(text)
        if match and path:
            first, count = int(match.group(1)), int(match.group(2) or 1)
            lines.update((path, str(number)) for number in range(first, first + count))
    return lines


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    changed = changed_lines(args.lines_from_diff) if args.lines_from_diff else None
    units = args.units or list(UNITS)
    pool = {"control": [], "data": []}
    for unit in units:
        for path, number, line, kind in candidate_lines(unit):
            if changed is not None and (path, str(number)) not in changed:
                continue
            if (path, str(number)) not in taken:
                pool[kind].append((unit, path, number, line, kind))
    wanted = args.count
    control = wanted // 2 if args.control is None else min(args.control, wanted)
    picked = (shuf(pool["control"], control, "control")
              + shuf(pool["data"], wanted - control, "data"))
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit, path, number, line, kind in picked:
        new = mutate(line, next_id % len(OPERATORS))
        if new is None or new == line:
            continue
        rows.append({
            "id": str(next_id), "unit": unit, "kind": kind, "origin": "drawn", "file": path,
            "line": str(number), "old": line.strip(), "new": new.strip(),
            "test": UNITS[unit][1], "waiver": "", "note": ""})
        next_id += 1
    write_table(rows)
    print(f"table has {len(rows)} rows")


# ----------------------------------------------------------------------------
# Mutated copies
# ----------------------------------------------------------------------------
def design_asserts_off(work):
    """Empty the assertion macros of the copy's RTL and of the reference checkers
    bound into it. The testbench keeps its own."""
    header = work / "rtl" / "common" / "dbk_assert.svh"
    text = header.read_text()
    guard_end = text.rstrip().rfind("`endif")
    if guard_end < 0:
        raise RuntimeError(f"{header}: no include guard to extend")
    header.write_text(text[:guard_end]
                      + "`define DBK_ASSERT_OFF(name, prop, clk, rst_n)\n"
                      + "`define DBK_ASSERT_KNOWN_OFF(name, sig, clk, rst_n)\n\n"
                      + text[guard_end:])
    sources = sorted((work / "rtl").rglob("*.sv"))
    sources += sorted((work / "dv" / "checkers").glob("*.sv"))
    for path in sources:
        text = path.read_text()
        off = re.sub(r"`(DBK_ASSERT(?:_KNOWN)?)\(", r"`\1_OFF(", text)
        if off != text:
            path.write_text(off)


def make_copy(row, name, asserts=True):
    """Copy the project and plant the fault. Returns (work, message)."""
    work = ROOT / "build" / "mutants" / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            # Byte code can be written by tests running beside the copy, so it stays out
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, work / item)
    index, message = locate(row, work)
    if index is None:
        return None, message
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if not asserts:
        design_asserts_off(work)
    return work, message


# ----------------------------------------------------------------------------
# Equivalence proof of one row
# ----------------------------------------------------------------------------
RAM_WRAPPERS = ("rtl/common/dbk_ram_sp.sv", "rtl/common/dbk_ram_1r1w.sv")


def expand_list(root, name, files, includes):
    for entry in (root / name).read_text().split():
        if entry.startswith("+incdir+"):
            includes.append(str(root / entry.removeprefix("+incdir+")))
        elif entry == "-f":
            continue
        elif entry.endswith(".f"):
            expand_list(root, entry, files, includes)
        elif entry.endswith(".sv"):
            files.append(entry)


def netlist_script(root, proof, name, output):
    files, includes = [], []
    for listing in ["rtl/common/common.f"] + proof["files"]:
        expand_list(root, listing, files, includes)
    sources = [str(root / path) for path in files if path not in RAM_WRAPPERS]
    sources.append(str(PROOF_DIR / "ram_cut.sv"))
    cut = ["mutant_ram_port"] + proof.get("cut", [])
    top = proof["top"]
    defines = " ".join(f"-D {define}" for define in ["SYNTHESIS"] + proof["defines"])
    defines += "".join(f" -G {name}={value}"
                       for name, value in proof.get("parameters", {}).items())
    lines = [
        f"read_slang {defines} --best-effort-hierarchy "
        + " ".join(f"-I {path}" for path in includes) + " "
        + " ".join(sources) + f" --top {top}",
        f"hierarchy -top {top}",
    ]
    lines += [f"blackbox {module}*" for module in cut]
    # Out-of-range selects read as zero in both copies, so that an unreachable
    # index cannot make the copies differ in an induction step
    lines += ["proc", "flatten", "memory -nomap", "memory_map", "techmap t:$shiftx",
              "setundef -zero"]
    lines += [f"expose -evert {top}/t:{module}*" for module in cut]
    lines += [f"delete ={module}*" for module in cut]
    lines.append(f"select -set registers {top}/t:$*ff* %co1:+[Q] {top}/w:* %i")
    lines += ["expose @registers", f"rename {top} {name}_core", f"write_rtlil {output}"]
    return "\n".join(lines) + "\n"


def module_ports(netlist):
    ports = []
    for line in netlist.read_text().splitlines():
        match = re.match(r"\s*wire (?:width (\d+) )?(input|output) (\d+) \\(\S+)$", line)
        if match:
            ports.append((int(match.group(3)), match.group(4), match.group(2),
                          int(match.group(1) or 1)))
    return [port[1:] for port in sorted(ports)]


def shim_text(name, ports, mask, extra):
    """Module name around name_core with the masked outputs gated."""
    def ident(port):
        return f"\\{port} " if not re.fullmatch(r"[A-Za-z_]\w*", port) else port
    lines = [f"module {name} ("]
    lines.append(",\n".join(f"    {direction} [{width - 1}:0] {ident(port)}"
                              for port, direction, width in ports))
    lines.append(");")
    lines += [f"  {line}" for line in extra]
    for port, _, width in ports:
        if port in mask:
            lines.append(f"  wire [{width - 1}:0] raw_{port};")
            lines.append(f"  assign {ident(port)} = " + mask[port].replace("RAW", f"raw_{port}") + ";")
    connections = [f"    .{ident(port)}({'raw_' + port if port in mask else ident(port)})"
                   for port, _, _ in ports]
    lines.append(f"  {name}_core u_core (\n" + ",\n".join(connections) + "\n  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def sby_verdict(result, folder):
    status_file = folder / "mutant" / "status"
    status = status_file.read_text().split() if status_file.exists() else []
    if result.returncode == 0 and status[:1] == ["PASS"]:
        return "proved equivalent"
    if status[:1] == ["FAIL"]:
        return "proof failed"
    if status[:1] == ["ERROR"]:
        return "proof error"
    return "proof undecided"


def prove_miter(row, proof, work, folder, env):
    """The design and the mutated module, renamed, in a miter of the proof."""
    files, includes = [], []
    for listing in ["rtl/common/common.f"] + proof["files"]:
        expand_list(ROOT, listing, files, includes)
    sources = [ROOT / path for path in files if path not in RAM_WRAPPERS]
    module = proof["module"]
    gate = re.sub(rf"^module {module}\b", f"module {module}_gate",
                  (work / row["file"]).read_text(), count=1, flags=re.M)
    (folder / "gate.sv").write_text(gate)
    sources += [folder / "gate.sv", PROOF_DIR / proof["miter"]]

    # Headers come from the copy, because the mutated module may use the
    # emptied assertion macros that only the copy's header defines
    headers = [path for include in includes
               for path in sorted((work / Path(include).relative_to(ROOT)).glob("*.svh"))]
    (folder / "mutant.sby").write_text(
        f"[options]\nmode prove\ndepth {proof.get('depth', PROOF_DEPTH)}\n\n"
        "[engines]\nsmtbmc bitwuzla\n\n"
        "[script]\n"
        "read_slang -D SYNTHESIS -I . --top miter_top "
        + " ".join(path.name for path in sources) + "\n"
        "prep -top miter_top\nflatten\nsetundef -undriven -anyseq\nsetundef -zero -init\n\n"
        "[files]\n" + "\n".join(str(path) for path in headers + sources) + "\n")
    result = subprocess.run(["sby", "-f", "mutant.sby"], cwd=folder, capture_output=True,
                            text=True, env=env, timeout=3600)
    return sby_verdict(result, folder), folder / "mutant" / "logfile.txt"


def prove_row(row, work=None, manual=True):
    """Returns (verdict, log path)."""
    proof = PROOFS.get(row["id"])
    if proof is None:
        return "no proof configured", None
    if work is None:
        work, message = make_copy(row, f"proof{row['id']}")
        if work is None:
            return message, None
    env = dict(os.environ, TMPDIR="/tmp")
    variants = [variant for variant in proof.get("variants", [{}])
                if manual or not variant.get("manual")]
    verdict, log = "no proof configured", None
    for variant in variants:
        name = variant.get("name")
        folder = ROOT / "build" / "mutants" / f"proof{row['id']}" / (name or "sby")
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        if "miter" in proof:
            verdict, log = prove_miter(row, proof, work, folder, env)
        else:
            verdict, log = prove_netlists(dict(proof, **variant), work, folder, env)
        if verdict != "proved equivalent":
            return verdict + (f" ({name})" if name else ""), log
    return verdict, log


def prove_netlists(proof, work, folder, env):
    """Register-matched miter of the design's and the copy's module."""
    sources = []
    for name, root in (("gold", ROOT), ("gate", work)):
        script = folder / f"{name}.ys"
        netlist = folder / f"{name}_core.il"
        script.write_text(netlist_script(root, proof, name, netlist))
        result = subprocess.run(["yosys", "-q", "-l", str(folder / f"{name}.log"), "-s", str(script)],
                                capture_output=True, text=True, env=env, timeout=1800)
        if result.returncode != 0:
            return f"proof netlist error ({name})", folder / f"{name}.log"
        ports = module_ports(netlist)
        shim = shim_text(name, ports, proof.get("mask", {}), proof.get("shim", []))
        (folder / f"{name}_shim.v").write_text(shim)
        sources += [netlist, folder / f"{name}_shim.v"]

    # Port widths for the wrapper
    widths = [f"localparam int W_{port} = {width};" for port, _, width in ports
              if re.fullmatch(r"[A-Za-z_]\w*", port)]
    (folder / "ports.svh").write_text("\n".join(widths) + "\n")
    wrapper = PROOF_DIR / proof["wrapper"]
    (folder / "mutant.sby").write_text(
        f"[options]\nmode prove\ndepth {proof.get('depth', PROOF_DEPTH)}\n\n"
        "[engines]\nsmtbmc bitwuzla\n\n"
        "[script]\n"
        "read_rtlil gold_core.il\nread_verilog gold_shim.v\n"
        "read_rtlil gate_core.il\nread_verilog gate_shim.v\nproc\n"
        "miter -equiv -flatten -make_outputs gold gate miter\n"
        f"read -formal {wrapper.name}\n"
        "hierarchy -top miter_top\nproc\nflatten\nsetundef -undriven -anyseq\n"
        "prep -top miter_top\nsetundef -zero -init\n\n"
        "[files]\n" + "\n".join(str(path) for path in sources + [folder / "ports.svh", wrapper])
        + "\n")
    result = subprocess.run(["sby", "-f", "mutant.sby"], cwd=folder, capture_output=True,
                            text=True, env=env, timeout=3600)
    return sby_verdict(result, folder), folder / "mutant" / "logfile.txt"


def prove(args):
    rows = {row["id"]: row for row in read_table()}
    status = 0
    for number in args.ids:
        if number not in rows:
            print(f"mutant {number}: no such row")
            status = 1
            continue
        verdict, log = prove_row(rows[number])
        print(f"mutant {number:>3} {verdict} ({log})")
        if verdict != "proved equivalent":
            status = 1
    return status


# ----------------------------------------------------------------------------
# Property checks
# ----------------------------------------------------------------------------
def run_check(name, root):
    sby = root / CHECKS[name]
    folder = root / "build" / "mutants" / "checks"
    folder.mkdir(parents=True, exist_ok=True)
    result = subprocess.run(["sby", "-f", "-d", str(folder / name), str(sby)], cwd=root,
                            capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"), timeout=3600)
    status_file = folder / name / "status"
    status = status_file.read_text().split() if status_file.exists() else []
    if result.returncode == 0 and status[:1] == ["PASS"]:
        return "pass"
    if status[:1] == ["FAIL"]:
        return "fail"
    return "error"


# ----------------------------------------------------------------------------
# Killing check of a row, read from the logs of its run
# ----------------------------------------------------------------------------
# Verilator prints a failed assertion or a $error or $fatal call as
#   [time] %Error: <file>:<line>: Assertion failed in <scope>: <message>
# where the message of the assertion macros reads "<scope>: assertion <name>
# failed" and that of an assertion without an action block "'assert' failed."
SIM_ASSERTION = re.compile(
    r"^(?:\[[^\]]*\]\s*)?%(?:Error|Fatal): (\S+?):(\d+): Assertion failed in (\S+?): ?(.*)$")
MACRO_MESSAGE = re.compile(r"\bassertion (\w+) failed$")
TB_ERROR = re.compile(r"^ERROR\b:?\s*(.*)$")
TB_FAILED = re.compile(r"^TEST FAILED:\s*(.*)$")
TB_WATCHDOG = re.compile(r"^watchdog\b")
# Counts and bare verdicts that only follow the check that failed
AFTERMATH = re.compile(r"^(\d+ errors\b.*|test failed)?$", re.IGNORECASE)
CYCLE_PREFIX = re.compile(r"^(?:t=\S+\s+)?cycle[ =]\d+:\s*")
MAX_MESSAGE = 160
DECLARATION = re.compile(r"^\s*(?:module|checker|interface|program)\s+(?:static\s+|automatic\s+)?(\w+)")


def shorten(text):
    text = " ".join(text.split())
    return text if len(text) <= MAX_MESSAGE else text[:MAX_MESSAGE - 3] + "..."


def source_path(work, file):
    """The copy's file that a log names. Verilator may give its name only."""
    path = Path(file) if Path(file).is_absolute() else work / file
    if path.exists():
        return path
    found = [match for folder in ("rtl", "dv") for match in (work / folder).rglob(Path(file).name)]
    return found[0] if len(found) == 1 else path


def enclosing_module(work, file, line):
    """Module or checker declared last before the line, else the file's stem."""
    path = source_path(work, file)
    name = Path(file).stem
    if path.exists():
        for text in path.read_text(errors="replace").splitlines()[:line]:
            match = DECLARATION.match(text)
            if match:
                name = match.group(1)
    return name, path


def sim_failure(text, work):
    """First failing check in a simulation log, or None."""
    for raw in text.splitlines():
        line = raw.strip()
        match = SIM_ASSERTION.match(line)
        if match:
            file, number, scope, message = match.groups()
            module, path = enclosing_module(work, file, int(number))
            message = message.strip()
            named = MACRO_MESSAGE.search(message)
            if named:
                return f"{named.group(1)} in {module}"
            label = scope.rsplit(".", 1)[-1]
            source = path.read_text(errors="replace") if path.exists() else ""
            if re.search(rf"\b{re.escape(label)}\s*:\s*assert\b", source):
                return f"{label} in {module}"
            if message == "'assert' failed.":
                return f"unnamed assertion at {file}:{number} in {module}"
            if AFTERMATH.match(message):
                continue
            if "watchdog" in message:
                return f"cycle watchdog ({shorten(message)})"
            plain = TB_ERROR.match(message)
            message = CYCLE_PREFIX.sub("", plain.group(1) if plain else message)
            design = path.exists() and path.is_relative_to(work / "rtl")
            owner = "check" if design else "testbench check"
            return f"{owner} in {module}: {shorten(message)}"
        for pattern in (TB_ERROR, TB_FAILED):
            match = pattern.match(line)
            if match:
                message = CYCLE_PREFIX.sub("", match.group(1))
                if "watchdog" in line:
                    return f"cycle watchdog ({shorten(line)})"
                if not AFTERMATH.match(message):
                    return f"testbench check: {shorten(message)}"
        if TB_WATCHDOG.match(line):
            return f"cycle watchdog ({shorten(line)})"
    return None


def sby_failure(folder):
    """First failed property of an sby run, or None."""
    log = folder / "logfile.txt"
    if not log.exists():
        return None
    for line in log.read_text(errors="replace").splitlines():
        match = re.search(r"Assert failed in (\S+?): (\S+?)(?:\.\d+-\S+)? \((\S+)\)", line)
        if match:
            _, place, name = match.groups()
            file, _, number = place.rpartition(":")
            if not number.isdigit():
                return f"assertion {name} at {place}"

            # The generated name hides the label, so it is read from the source
            module, path = enclosing_module(folder / "src", file, int(number))
            source = path.read_text(errors="replace").splitlines() if path.exists() else []
            text = source[int(number) - 1] if int(number) <= len(source) else ""
            label = re.search(r"\b(\w+)\s*:\s*assert\b", text)
            if label:
                return f"{label.group(1)} in {module}"
            return f"unnamed assertion at {place} in {module}"
    return None


def killing_check(row, verdict, work):
    """What stopped the row, for the results file."""
    test = row["test"]
    if verdict == "proved equivalent":
        return "proved equivalent"
    if verdict != "killed":
        return "none"
    if test.startswith("check-"):
        name = test.removeprefix("check-")
        found = sby_failure(work / "build" / "mutants" / "checks" / name)
        return (f"property check {name}: {found}" if found
                else f"property check {name} failed, no failed property recognized in its log")
    kind, _, name = test.partition("-")
    log = work / "build" / kind / name / "sim.log"
    found = sim_failure(log.read_text(errors="replace"), work) if log.exists() else None
    if found is None:
        where = log.relative_to(ROOT) if log.exists() else f"{log.name} of {test} (missing)"
        return f"no recognizable failing check in {where}"
    return found


# ----------------------------------------------------------------------------
# run
# ----------------------------------------------------------------------------
def run_one(row, asserts=True):
    """Returns (row, verdict, relocation message, killing check)."""
    test = row["test"]
    work, message = make_copy(row, f"m{row['id']}" + ("" if asserts else "_noassert"), asserts)
    if work is None:
        return row, message, "", "none"
    if test.startswith("prove-"):
        with memory_budget.reserve(MEMORY_PROOF):
            verdict, _ = prove_row(row, work, manual=False)
        return row, verdict, message, killing_check(row, verdict, work)
    if test.startswith("check-"):
        with memory_budget.reserve(MEMORY_PROOF):
            verdict = run_check(test.removeprefix("check-"), work)
        outcome = {"pass": "survived", "fail": "killed"}.get(verdict, "check error")
        return row, outcome, message, killing_check(row, outcome, work)
    name = test.removeprefix("unit-")
    settings = ["JOBS=1", "COVERAGE=0"]

    # The time limit of the build includes its wait for a memory share
    build = subprocess.run(
        ["make", "--no-print-directory", "-C", str(work), f"build/unit/{name}/Vtb"] + settings,
        capture_output=True, text=True, timeout=3600)
    if build.returncode != 0:
        return row, "build error", message, "none"
    result = subprocess.run(
        ["make", "--no-print-directory", "-C", str(work), test] + settings,
        capture_output=True, text=True, timeout=1800)
    output = result.stdout + result.stderr
    (work / "build" / "mutant_test.log").write_text(output)
    verdict = "killed" if result.returncode != 0 else "survived"
    return row, verdict, message, killing_check(row, verdict, work)


def known_survivors():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.startswith("mutant-"):
                name, _, reason = line.partition(" ")
                known[name.removeprefix("mutant-")] = reason.strip()
    return known


def run(args):
    # Every copy builds within the memory budget of this tree
    os.environ.setdefault("MEMORY_POOL", str(ROOT / "build" / "memory"))
    rows = read_table()
    known = known_survivors()
    if not rows:
        print("mutant table is empty")
        return 1
    joined = set()
    if JOINED.exists():
        joined = {line.split()[0] for line in JOINED.read_text().splitlines()
                  if line.strip() and not line.startswith("#")}
    active = [row for row in rows if row["unit"] in joined]
    if args.drawn:
        active = [row for row in active if row["origin"] == "drawn"]
    if args.ids:
        active = [row for row in active if row["id"] in args.ids]
    print(f"{len(active)} of {len(rows)} mutants belong to joined units"
          + (" and were drawn" if args.drawn else ""))
    if not args.design_asserts:
        print("design assertions off in every copy")
    waivers = [row for row in rows if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waived mutants, at most {MAX_WAIVERS} allowed")
        return 1

    # Listing only: no copy is made and nothing is built
    if args.list:
        gone = 0
        for row in active:
            index, message = locate(row)
            gone += index is None
            note = f" ({message})" if message else ""
            print(f"mutant {row['id']:>3} {row['unit']:<12} {row['test']:<18} "
                  f"{row['file']}:{row['line']}{note}")
        return 1 if gone else 0

    # A property check must hold on the design before it can kill a mutant
    failed = 0
    for name in sorted({row["test"].removeprefix("check-") for row in active
                        if row["test"].startswith("check-")}):
        verdict = run_check(name, ROOT)
        print(f"check {name} on the design: {verdict}")
        if verdict != "pass":
            failed += 1

    passed = listed = 0
    counts = {}
    results = []
    # Proofs and property checks take longest, so they start first. Results are
    # still reported in table order.
    first = sorted(range(len(active)),
                   key=lambda index: not active[index]["test"].startswith(("prove-", "check-")))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {index: pool.submit(run_one, active[index], args.design_asserts)
                   for index in first}
        for row, verdict, moved, check in (futures[index].result()
                                           for index in range(len(active))):
            counts[verdict] = counts.get(verdict, 0) + 1
            results.append((row["id"], verdict, check))
            note = f" ({moved})" if moved else ""
            if verdict in ("killed", "proved equivalent"):
                passed += 1
            elif verdict == "survived" and row["waiver"]:
                passed += 1
                note += f" (waived: {row['waiver']})"
            elif verdict != "line gone" and row["id"] in known:
                listed += 1
                note += f" (known issue: {known[row['id']]})"
            else:
                failed += 1
            print(f"mutant {row['id']:>3} {row['unit']:<12} {row['test']:<18} {verdict}{note}")
            if verdict == "killed":
                print(f"           killed by: {check}")

    # One line per row for the results table of the mutant document
    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    target = RESULTS if args.design_asserts else RESULTS.with_name("results_noassert.tsv")
    with target.open("w") as handle:
        handle.write("id\tresult\tcheck\n")
        for number, verdict, check in results:
            handle.write(f"{number}\t{verdict}\t{check}\n")
    print(f"results of each row in {target.relative_to(ROOT)}")
    print("totals: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    print(f"known surviving mutants: {listed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=TOTAL)
    draw_parser.add_argument("--lines-from-diff", metavar="BASE",
                             help="draw only over the lines of rtl added or changed "
                                  "since commit BASE")
    draw_parser.add_argument("--control", type=int, metavar="N",
                             help="lines of control logic among the count (half by default)")
    draw_parser.add_argument("units", nargs="*")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int,
                            default=int(os.environ.get("JOBS") or os.cpu_count() or 2))
    run_parser.add_argument("--drawn", action="store_true",
                            help="only the rows drawn by draw")
    run_parser.add_argument("--no-design-asserts", dest="design_asserts",
                            action="store_false",
                            help="build each copy with the assertion macros of its RTL "
                                 "emptied, to see whether the test's own checks catch a fault")
    run_parser.add_argument("--list", action="store_true",
                            help="list the rows that would run and check that their lines "
                                 "still stand, without building anything")
    run_parser.add_argument("ids", nargs="*")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("ids", nargs="+")
    sub.add_parser("relocate")
    args = parser.parse_args()
    commands = {"draw": draw, "run": run, "prove": prove, "relocate": relocate}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
