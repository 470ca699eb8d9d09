#!/usr/bin/env python3
# ============================================================================
# pnr_params.py : layout parameters against the elaborated dbk_top
# ============================================================================

import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONFIG = ROOT / "syn" / "pnr" / "config.mk"
OUTPUT = ROOT / "build" / "elab"

# Instance of each laid-out block in dbk_top. A block that the configuration
# gives parameters to must be listed here, or the check fails.
# The tau blocks take their layer from the tau finder, which passes it down.
INSTANCES = {
    "dbk_out_fmt":    "dbk_top.u_out_fmt",
    "dbk_sorter_jet": "dbk_top.u_jet_sorter",
    "dbk_tau_row":    "dbk_top.u_tau",
    "dbk_tau_window": "dbk_top.u_tau",
    "dbk_tau_maxima": "dbk_top.u_tau",
    "dbk_tau_sums":   "dbk_top.u_tau",
    "dbk_tau_tile":   "dbk_top.u_tau",
    "dbk_tau_cut":    "dbk_top.u_tau",
    "dbk_readout_buffer": "dbk_top.u_readout.u_latency_buffer",
    "dbk_readout_copy":   "dbk_top.u_readout.u_copy",
    "dbk_readout_derand": "dbk_top.u_readout.u_derandomizer",
}


# ----------------------------------------------------------------------------
# Parameters typed in the layout configuration
# ----------------------------------------------------------------------------
def typed_parameters(build):
    blocks = re.findall(r"^DBK_PARAMS_(\w+)\s*=", CONFIG.read_text(), flags=re.M)
    if not blocks:
        raise RuntimeError(f"{CONFIG.name}: no DBK_PARAMS_ line")
    typed = {}
    for block in blocks:
        # The flow receives these as VERILOG_TOP_PARAMS, so make expands them
        # exactly as the flow does
        result = subprocess.run(
            ["make", "-s", "--no-print-directory", "-f", str(CONFIG), "-f", "-",
             f"DBK_REPO={ROOT}", f"DBK_BUILD={build}", f"DBK_BLOCK={block}", "dbk-params"],
            input="dbk-params:\n\t@echo '$(VERILOG_TOP_PARAMS)'\n",
            capture_output=True, text=True)
        if result.returncode != 0:
            raise RuntimeError(f"make cannot read {CONFIG.name}\n{result.stderr.strip()}")
        words = result.stdout.split()
        if not words or len(words) % 2:
            raise RuntimeError(f"{block}: parameters '{result.stdout.strip()}' in build "
                               f"{build} are not name and value pairs")
        typed[block] = dict(zip(words[0::2], words[1::2]))
    return typed


# ----------------------------------------------------------------------------
# Values of the instances, as slang elaborates dbk_top
# ----------------------------------------------------------------------------
def elaborated_parameters(build, blocks):
    defines = subprocess.run(
        ["bash", "-c", f". scripts/builds.sh && build_defines {build}"],
        cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    OUTPUT.mkdir(parents=True, exist_ok=True)
    dump = OUTPUT / f"{build}.pnr_params.json"
    instances = sorted({INSTANCES[block] for block in blocks})
    scopes = [word for path in instances for word in ("--ast-json-scope", path)]
    result = subprocess.run(
        ["slang", "--quiet", *defines, "-f", "rtl/dbk_top.f", "--top", "dbk_top",
         "--ast-json", str(dump), *scopes],
        cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        lines = (result.stdout + result.stderr).strip().splitlines()
        raise RuntimeError("slang failed\n" + "\n".join(lines[-20:]))

    # slang writes the scopes as a list without its brackets, each named by
    # its instance name alone. An enumerated value is also known by the name
    # of the constant it was given.
    paths = {path.split(".")[-1]: path for path in instances}
    if len(paths) != len(instances):
        raise RuntimeError("two checked instances share an instance name")
    values = {}
    for scope in json.loads("[" + dump.read_text() + "]"):
        path = paths.get(scope.get("name", ""), "")
        members = scope.get("body", {}).get("members", [])
        values[path] = {}
        for member in members:
            if member.get("kind") != "Parameter":
                continue
            symbol = member.get("initializer", {}).get("symbol", "").split()
            values[path][member["name"]] = {member.get("value", ""), *symbol[-1:]}
    return values


def main():
    if len(sys.argv) != 2:
        print("usage: pnr_params.py <build>")
        return 1
    build = sys.argv[1]
    try:
        typed = typed_parameters(build)
        unknown = sorted(set(typed) - set(INSTANCES))
        if unknown:
            print(f"pnr params {build}: no instance known for {', '.join(unknown)}")
            return 1
        values = elaborated_parameters(build, sorted(typed))
    except (RuntimeError, subprocess.CalledProcessError, json.JSONDecodeError) as error:
        print(f"pnr params {build}: {error}")
        return 1

    # Compare
    status = 0
    checked = []
    for block, parameters in sorted(typed.items()):
        found = values.get(INSTANCES[block], {})
        for name, value in parameters.items():
            if name not in found:
                print(f"pnr params {build}: {INSTANCES[block]} has no parameter {name}")
                status = 1
            elif value not in found[name] and value.split("::")[-1] not in found[name]:
                print(f"pnr params {build}: {block} {name} is {value} in {CONFIG.name}, "
                      f"but {INSTANCES[block]} elaborates to {' or '.join(sorted(found[name]))}")
                status = 1
            else:
                checked.append(f"{block} {name} {value}")
    if status == 0:
        print(f"pnr params {build}: {', '.join(checked)} as elaborated in dbk_top")
    return status


if __name__ == "__main__":
    sys.exit(main())
