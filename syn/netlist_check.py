#!/usr/bin/env python3
# Whole-netlist check of the synthesized top

import argparse
import collections
import json
import os
import re
import subprocess
import sys
from pathlib import Path

# A unit instance must keep at least this share of its RTL register and array bits as flops.
# Synthesis removes constant and unread bits, but a unit cut off by a bad driver keeps almost none.
FLOP_SHARE = 0.5

FLOP_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)\w*_ASAP7")
MACRO_CELL = re.compile(r"^fake(ram|regfile)")
RTL_FLOP = re.compile(r"^\$(dff|dffe|sdff|sdffe|sdffce|adff|adffe|aldff|aldffe|dffsr|dffsre)_(\d+)$")
NETLIST_MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
NETLIST_CELL = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def fail(message):
    print(f"netlist_check: FAIL {message}")
    sys.exit(1)


def path_parts(path):
    return re.findall(r"[^.\[]+(?:\[[^\]]*\])?", path)


def unit_of(path):
    """Name the top-level unit instance of a hierarchical path, or None for the top's own logic"""
    parts = path_parts(path)
    for index, part in enumerate(parts):
        if part.startswith("u_"):
            return ".".join(parts[: index + 1])
    return None


def rtl_reference(build, work):
    """Count register bits, array bits and macros of each unit instance in the RTL"""
    stat_file = work / "rtl_stat.json"
    script = (
        "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --no-proc "
        f"-f rtl/pfh_{build}.f --top pfh_top; hierarchy -check -top pfh_top; proc -norom; opt_clean; "
        f"tee -q -o {stat_file} stat -width -json"
    )
    print(f"netlist_check: reading the {build} RTL with the hierarchy kept")
    yosys = os.environ.get("YOSYS", "yosys")
    result = subprocess.run([yosys, "-q", "-l", str(work / "rtl_stat.log"), "-p", script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if result.returncode != 0 or not stat_file.exists():
        fail(f"Yosys could not read the RTL, see {work / 'rtl_stat.log'}")

    flops = collections.Counter()
    macros = collections.Counter()
    for name, module in json.loads(stat_file.read_text())["modules"].items():
        kind, _, path = name.lstrip("\\").partition("$")
        if not path.startswith("pfh_top."):
            continue
        unit = unit_of(path[len("pfh_top."):])
        if MACRO_CELL.match(kind):
            macros[unit] += 1
            continue
        for cell_type, count in module["num_cells_by_type"].items():
            match = RTL_FLOP.match(cell_type)
            if match:
                flops[unit] += count * int(match.group(2))
        flops[unit] += module["num_memory_bits"]
    return flops, macros


def read_modules(netlist):
    """List the cells of every module in the netlist as (type, instance) pairs"""
    modules = {}
    cells = None
    for line in netlist.read_text().splitlines():
        match = NETLIST_MODULE.match(line)
        if match:
            cells = modules.setdefault(match.group(1).lstrip("\\"), [])
            continue
        if line.startswith("endmodule"):
            cells = None
            continue
        match = NETLIST_CELL.match(line) if cells is not None else None
        if not match or match.group(1) in ("input", "output", "inout", "wire", "reg", "assign"):
            continue
        cells.append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\")))
    return modules


def module_totals(modules, name, totals, open_modules=()):
    """Count the flops, macros and cells under one module, through every module it instantiates"""
    if name in totals:
        return totals[name]
    if name in open_modules:
        fail(f"module {name} instantiates itself")
    count = collections.Counter()
    for cell_type, _ in modules[name]:
        if cell_type in modules:
            count.update(module_totals(modules, cell_type, totals, (*open_modules, name)))
            continue
        count["cells"] += 1
        if FLOP_CELL.match(cell_type):
            count["flops"] += 1
        elif MACRO_CELL.match(cell_type):
            count["macros"] += 1
    totals[name] = count
    return count


def netlist_counts(netlist, units):
    """Count flops, macros and cells of each unit instance in the netlist"""
    flops = collections.Counter()
    macros = collections.Counter()
    cells = collections.Counter()
    modules = read_modules(netlist)
    if "pfh_top" not in modules:
        fail(f"{netlist} has no module pfh_top")
    print(f"netlist_check: {len(modules)} modules in the netlist")

    # Find the unit anywhere in a cell name, since flattened cells carry the unit's path
    # and mapped arrays a prefix such as $memory
    names = "|".join(re.escape(unit) for unit in sorted(units, key=len, reverse=True))
    unit_name = re.compile(rf"(?:^|(?<=[\\$]))({names})(?=[.\[$]|$)")

    # Count a kept module's instance with everything below it
    totals = {}
    for cell_type, instance in modules["pfh_top"]:
        found = unit_name.search(instance)
        unit = found.group(1) if found else None
        if cell_type in modules:
            count = module_totals(modules, cell_type, totals)
            flops[unit] += count["flops"]
            macros[unit] += count["macros"]
            cells[unit] += count["cells"]
            continue
        cells[unit] += 1
        if FLOP_CELL.match(cell_type):
            flops[unit] += 1
        elif MACRO_CELL.match(cell_type):
            macros[unit] += 1
    return flops, macros, cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("work_home", type=Path)
    args = parser.parse_args()

    design = f"pfh_top_{args.build}"
    logs = args.work_home / "logs" / "asap7" / design / "base"
    netlist = args.work_home / "results" / "asap7" / design / "base" / "1_2_yosys.v"

    # Scan the synthesis logs for nets with two drivers
    for log in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
        path = logs / log
        if not path.exists():
            fail(f"{path} is missing")
        conflicts = path.read_text().count("multiple conflicting drivers")
        print(f"netlist_check: {log} reports {conflicts} conflicting drivers")
        if conflicts:
            fail(f"{conflicts} nets with conflicting drivers in {log}")
    if not netlist.exists():
        fail(f"{netlist} is missing")

    # Compare each unit instance against the RTL
    rtl_flops, rtl_macros = rtl_reference(args.build, args.work_home)
    print(f"netlist_check: reading {netlist}")
    units = [unit for unit in set(rtl_flops) | set(rtl_macros) if unit is not None]
    net_flops, net_macros, net_cells = netlist_counts(netlist, units)
    if sum(net_cells.values()) == 0:
        fail("no cells found in the netlist")

    failures = 0
    print(f"netlist_check: {'instance':28} {'rtl bits':>9} {'flops':>7} {'share':>6} "
          f"{'rtl macros':>10} {'macros':>7} {'cells':>8}")
    for unit in sorted(set(rtl_flops) | set(rtl_macros) | set(net_cells), key=str):
        name = unit or "(top level)"
        share = net_flops[unit] / rtl_flops[unit] if rtl_flops[unit] else 1.0
        faults = []
        if share < FLOP_SHARE:
            faults.append(f"keeps under {FLOP_SHARE:.0%} of its bits")
        if net_macros[unit] != rtl_macros[unit]:
            faults.append("macro count differs")
        failures += bool(faults)
        print(f"netlist_check: {name:28} {rtl_flops[unit]:9} {net_flops[unit]:7} {share:6.0%} "
              f"{rtl_macros[unit]:10} {net_macros[unit]:7} {net_cells[unit]:8}"
              + (f"  FAIL {', '.join(faults)}" if faults else ""))

    print(f"netlist_check: {sum(net_cells.values())} cells, {sum(net_flops.values())} flops, "
          f"{sum(net_macros.values())} macros")
    if failures:
        fail(f"{failures} unit instances are not whole")
    print("netlist_check: every unit instance is whole")


if __name__ == "__main__":
    main()
