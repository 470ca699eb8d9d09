#!/usr/bin/env python3
# ============================================================================
# fingerprint.py : layout-input fingerprints of the layout blocks
# ============================================================================

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

RTLIL_NAME = "1_1_yosys_canonicalize.rtlil"

# The flow's own variables and those of make itself, which reach the
# recipe environment but are not given by the configuration
NOT_CONFIG = {
    "DBK_BLOCK", "DBK_BUILD", "DESIGN_CONFIG", "FLOW_HOME", "MAKEFLAGS", "MAKELEVEL",
    "MFLAGS", "MAKEOVERRIDES", "PATH", "PWD", "OLDPWD", "SHLVL", "_", "HOME", "TMPDIR",
}

# The file list names every source of the design, so a file added to one unit
# would change it for every block. The sources enter through the elaborated
# design instead, which holds exactly what the block reads.
THROUGH_DESIGN = {"VERILOG_FILES", "VERILOG_INCLUDE_DIRS"}

SOURCE_SUFFIXES = (".sv", ".svh", ".v")

TOP_MODULE = re.compile(r"^attribute \\top 1\n(?:attribute .*\n)*module \\(\S+)\n(.*?)^end$",
                        re.S | re.M)
PORT = re.compile(r"^\s*wire (?:.* )?(input|output|inout) \d+ \\(\S+)$")

# The constraint file is written for every block and picks its clocks and port
# groups by port name. It is run here against stand-ins of the timer's
# commands that take the block's ports and record each constraint as it is
# given, so that the block's share of the file is hashed and a constraint on
# ports that the block lacks leaves its fingerprint as it is.
SDC_STANDINS = r"""
set constraints {}
proc match_ports {ports patterns} {
  set found {}
  foreach pattern $patterns {
    foreach port $ports {
      if {[string match $pattern $port]} { lappend found $port }
    }
  }
  return $found
}
proc get_ports {args} {
  set patterns [lsearch -all -inline -not -exact $args -quiet]
  return [match_ports [concat $::inputs $::outputs] [join $patterns]]
}
proc current_design {} { return $::design }
proc all_inputs {} { return $::inputs }
proc all_outputs {} { return $::outputs }
proc get_full_name {object} { return $object }
proc get_clocks {name} { return "clock:$name" }
proc all_registers {args} {
  return [list "register of [lindex $args [expr {[lsearch $args -clock] + 1}]]"]
}
foreach command {create_clock set_max_delay set_min_delay set_false_path
                 set_input_delay set_output_delay set_multicycle_path
                 set_clock_groups set_clock_uncertainty set_load set_driving_cell} {
  proc $command {args} "lappend ::constraints \[list $command {*}\$args\]"
}
source [lindex $argv 0]
foreach constraint $constraints { puts $constraint }
"""


class FingerprintError(Exception):
    pass


def sha256(data):
    return hashlib.sha256(data).hexdigest()


def flow_home():
    home = os.environ.get("FLOW_HOME")
    if not home or not Path(home, "Makefile").is_file():
        raise FingerprintError("FLOW_HOME must name the OpenROAD flow folder")
    return Path(home)


# ----------------------------------------------------------------------------
# Elaborated design
# ----------------------------------------------------------------------------
# The flow's canonicalize step reads the design with its own slang frontend,
# keeps the block's hierarchy only and, as a repeatable build, drops the
# source attributes, so line moves and code under SYNTHESIS leave it unchanged.
def elaborated_design(tree, block, build, work):
    config = tree / "syn/pnr/config.mk"
    command = [
        "make", "-s", "-f", str(flow_home() / "Makefile"), f"DESIGN_CONFIG={config}",
        f"DBK_BLOCK={block}", f"DBK_BUILD={build}", f"WORK_HOME={work}",
        "SYNTH_REPEATABLE_BUILD=1", "do-yosys-canonicalize",
    ]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    rtlil = list(Path(work).glob(f"results/*/*/base/{RTLIL_NAME}"))
    if result.returncode != 0 or len(rtlil) != 1:
        tail = "\n".join((result.stdout + result.stderr).splitlines()[-15:])
        raise FingerprintError(f"{block}: the flow did not elaborate the block\n{tail}")
    return rtlil[0].read_bytes()


# ----------------------------------------------------------------------------
# Modules of the elaborated design
# ----------------------------------------------------------------------------
# The reader knows every statement that the RTLIL writer puts in a module and
# fails on any other line, so that a change of the writer cannot hide a cell.
LIBRARY_ATTRIBUTES = {"\\blackbox", "\\whitebox"}
MODULE_STATEMENTS = {"attribute", "parameter", "wire", "connect"}
PROCESS_STATEMENTS = {"attribute", "assign", "case", "sync", "update", "memwr"}
SOURCE_NAME = re.compile(r"\\([A-Za-z_]\w*)(?:\$.+)?"
                         r"|\$paramod(?:\$[0-9a-f]+)?\\([A-Za-z_]\w*)(?:\\.*)?")


def rtlil_modules(rtlil):
    modules = {}
    attributes = []
    module = None
    in_cell = False
    process_depth = 0
    for number, line in enumerate(rtlil.decode().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        keyword = words[0]
        known = True

        if process_depth:
            if keyword in ("process", "switch"):
                process_depth += 1
            elif keyword == "end":
                process_depth -= 1
            else:
                known = keyword in PROCESS_STATEMENTS
        elif in_cell:
            if keyword == "end":
                in_cell = False
            else:
                known = keyword in ("parameter", "connect")
        elif module is None:
            if keyword == "attribute" and len(words) >= 2:
                attributes.append(words[1])
            elif keyword == "module" and len(words) == 2 and words[1] not in modules:
                module = {"attributes": attributes, "cells": [], "storage": 0}
                modules[words[1]] = module
                attributes = []
            else:
                known = keyword == "autoidx"
        elif keyword == "end":
            module = None
        elif keyword == "cell" and len(words) == 3:
            module["cells"].append(words[1])
            in_cell = True
        elif keyword in ("memory", "process"):
            module["storage"] += 1
            process_depth = int(keyword == "process")
        else:
            known = keyword in MODULE_STATEMENTS

        if not known:
            raise FingerprintError(f"RTLIL line {number} not understood: {line.strip()[:80]}")
    if module is not None or in_cell or process_depth:
        raise FingerprintError("RTLIL ends inside a module")
    return modules


def design_modules(rtlil):
    """Top module and the own cell count of every module reached from it."""
    modules = rtlil_modules(rtlil)
    tops = [name for name, module in modules.items() if "\\top" in module["attributes"]]
    if len(tops) != 1:
        raise FingerprintError(f"{len(tops)} top modules in the elaborated design")
    library = {name for name, module in modules.items()
               if LIBRARY_ATTRIBUTES & set(module["attributes"])}

    # Library cells, macros and internal cells are logic, other modules are
    # instances of the design
    own = {}
    pending = [tops[0]]
    while pending:
        name = pending.pop()
        if name in own:
            continue
        count = modules[name]["storage"]
        for kind in modules[name]["cells"]:
            if kind in library or (kind not in modules and kind.startswith("$")):
                count += 1
            elif kind in modules:
                pending.append(kind)
            else:
                raise FingerprintError(f"{name} holds a cell of {kind}, which is not defined")
        own[name] = count
    return tops[0], own


def source_name(name):
    match = SOURCE_NAME.fullmatch(name)
    if not match:
        raise FingerprintError(f"module name {name} not understood")
    return match.group(1) or match.group(2)


# The design is elaborated with the flow step of the blocks and the
# configuration of a block of that name, which gives it no parameters
def logic_modules(tree, build, design="dbk_top"):
    """Modules of the design that hold logic of their own, with their instances."""
    with tempfile.TemporaryDirectory(prefix=f"fp_{design}_") as work:
        rtlil = elaborated_design(tree, design, build, work)
    top, own = design_modules(rtlil)
    if source_name(top) != design:
        raise FingerprintError(f"{design}: the elaborated top is {top}")
    logic = {}
    for name, count in own.items():
        if count:
            module = source_name(name)
            logic[module] = logic.get(module, 0) + 1
    if not logic:
        raise FingerprintError(f"{design}: no module holds logic")
    return logic


def top_ports(rtlil):
    match = TOP_MODULE.search(rtlil.decode())
    if not match:
        raise FingerprintError("no top module in the elaborated design")
    ports = {"design": match.group(1), "input": [], "output": [], "inout": []}
    for line in match.group(2).splitlines():
        port = PORT.match(line)
        if port:
            ports[port.group(1)].append(port.group(2))
    if not ports["input"] and not ports["output"]:
        raise FingerprintError(f"{match.group(1)} has no ports")
    return ports


def block_constraints(sdc, ports, work):
    script = Path(work) / "standins.tcl"
    script.write_text(f"set design {{{ports['design']}}}\n"
                      f"set inputs {{{' '.join(ports['input'])}}}\n"
                      f"set outputs {{{' '.join(ports['output'] + ports['inout'])}}}\n"
                      + SDC_STANDINS)
    result = subprocess.run(["tclsh", str(script), str(sdc)], capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        raise FingerprintError(f"{sdc.name} did not run against the block's ports\n"
                               f"{result.stderr.strip()}")
    return result.stdout


# ----------------------------------------------------------------------------
# Configuration variables and the files they name
# ----------------------------------------------------------------------------
def config_variables(tree, block, build, work):
    config = tree / "syn/pnr/config.mk"
    printer = Path(work) / "print.mk"
    printer.write_text("dbk-print-env:\n\t@env -0\n")
    command = [
        "make", "-s", "-f", str(config), "-f", str(printer), f"DESIGN_CONFIG={config}",
        f"DBK_BLOCK={block}", f"DBK_BUILD={build}", "dbk-print-env",
    ]
    environment = {"PATH": os.environ["PATH"]}
    result = subprocess.run(command, cwd=work, capture_output=True, env=environment)
    if result.returncode != 0:
        raise FingerprintError(f"{block}: configuration not readable\n"
                               f"{result.stderr.decode(errors='replace')}")
    variables = {}
    for entry in result.stdout.decode().split("\0"):
        name, _, value = entry.partition("=")
        value = " ".join(value.split()).replace(str(tree), "<repo>")
        # An empty variable reads as unset in the flow
        if name and value and name not in NOT_CONFIG:
            variables[name] = value
    return variables


def named_files(tree, variables, constraints):
    files = {}
    for name, value in variables.items():
        if name in THROUGH_DESIGN:
            continue
        if name == "SDC_FILE":
            files[value] = sha256(constraints.encode())
            continue
        for token in value.split():
            if not token.startswith("<repo>/") or token.endswith(SOURCE_SUFFIXES):
                continue
            path = tree / token[len("<repo>/"):]
            if not path.is_file():
                raise FingerprintError(f"{name} names {token}, which is missing")
            files[token] = sha256(path.read_bytes())
    return files


# The module names of the block come with its fingerprint for the coverage
# check of make pnr-summary and are not hashed
def fingerprint(tree, block, build):
    with tempfile.TemporaryDirectory(prefix=f"fp_{block}_") as work:
        rtlil = elaborated_design(tree, block, build, work)
        variables = config_variables(tree, block, build, work)
        sdc = tree / variables["SDC_FILE"].replace("<repo>/", "", 1)
        constraints = block_constraints(sdc, top_ports(rtlil), work)
    design = sha256(rtlil)
    files = named_files(tree, variables, constraints)
    config = {name: value for name, value in variables.items() if name not in THROUGH_DESIGN}
    inputs = {"design": design, "variables": config, "files": files}
    canonical = json.dumps(inputs, sort_keys=True).encode()
    modules = sorted({source_name(name) for name in design_modules(rtlil)[1]})
    return sha256(canonical)[:16], inputs, modules


def fingerprints(tree, blocks, build, jobs):
    found = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(fingerprint, tree, block, build): block for block in blocks}
        for future in concurrent.futures.as_completed(futures):
            block = futures[future]
            try:
                found[block] = future.result()
            except FingerprintError as error:
                found[block] = error
    return found


# ----------------------------------------------------------------------------
# Versions of the flow and its tools
# ----------------------------------------------------------------------------
def first_line(command):
    result = subprocess.run(command, capture_output=True, text=True)
    lines = (result.stdout + result.stderr).strip().splitlines()
    if result.returncode != 0 or not lines:
        raise FingerprintError(f"'{' '.join(command)}' gave no version")
    return lines[0].strip()


def tool_versions():
    home = flow_home()
    digest = hashlib.sha256()
    scripts = sorted(home.glob("scripts/*")) + sorted(home.glob("platforms/asap7/*.mk"))
    for path in [home / "Makefile"] + scripts:
        if path.is_file():
            digest.update(path.name.encode() + b"\0" + path.read_bytes())
    yosys = first_line(["yosys", "-V"]).split(" (")[0]
    openroad = first_line(["openroad", "-version"])
    return {"flow": digest.hexdigest()[:12], "openroad": openroad, "yosys": yosys}


def main():
    parser = argparse.ArgumentParser(description="Layout-input fingerprints")
    parser.add_argument("blocks", nargs="+")
    parser.add_argument("--tree", default=".", help="work tree to read (default: .)")
    parser.add_argument("--build", default="small")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--inputs", action="store_true", help="print the hashed inputs")
    parser.add_argument("--design", action="store_true",
                        help="print the hash of the elaborated design alone")
    args = parser.parse_args()

    tree = Path(args.tree).resolve()
    failed = False
    results = fingerprints(tree, args.blocks, args.build, args.jobs)
    for block in args.blocks:
        result = results[block]
        if isinstance(result, FingerprintError):
            print(f"{block:<24} FAIL: {result}")
            failed = True
            continue
        print(f"{block:<24} {result[1]['design'] if args.design else result[0]}")
        if args.inputs:
            print(json.dumps(result[1], indent=2, sort_keys=True))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
