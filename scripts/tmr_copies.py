#!/usr/bin/env python3
"""Count the register copies under the TMR copy modules of a netlist.

  tmr_copies.py NETLIST TOP required|optional FAMILY... [--routed FLAT_NETLIST]

With --routed, the copies found in the hierarchical NETLIST are counted again
in the flat routed netlist of the same top, by the instance path of each copy,
and every driver that reaches two copies of one group is checked. Pin
directions come from the LEF files of the ASAP7 platform under FLOW_HOME.
"""

import os
import re
import sys
from collections import defaultdict
from pathlib import Path

REGISTER_CELL = re.compile(r"^(DFF|SDF|DHL|DLL)", re.IGNORECASE)


def read_netlist(path):
    """Return module name -> list of (cell type, instance name)."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/|\(\*.*?\*\)", "", open(path).read(), flags=re.S)
    modules = {}
    for match in re.finditer(r"\bmodule\s+(\S+?)\s*[(;#](.*?)\bendmodule\b", text, re.S):
        body = match.group(2)
        instances = re.findall(r"^\s*(\\\S+|[\w$]+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[\w$.\[\]]+)\s*\(", body, re.M | re.S)
        modules[match.group(1)] = [
            (cell, name) for cell, name in instances
            if cell not in ("module", "input", "output", "inout", "wire", "assign")]
    return modules


def instantiated_modules(top, rtl_dir):
    """Return the modules that the RTL of top instantiates, top included."""
    bodies = {}
    for path in sorted(rtl_dir.glob("*.sv")):
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        for match in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, re.S):
            bodies[match.group(1)] = match.group(2)
    # Any other module named in a body counts as instantiated, so a doubt keeps the check
    used = set()
    pending = [top]
    while pending:
        module = pending.pop()
        if module in used:
            continue
        used.add(module)
        words = set(re.findall(r"\b\w+\b", bodies.get(module, "")))
        pending.extend(words & bodies.keys())
    return used


def copy_group(parent, name):
    """Copies of one register share the instance path above their generate index."""
    name = name.lstrip("\\")
    return name.split(".gen_copy[")[0] if ".gen_copy[" in name else parent


def copies_agree(counts):
    """Copies of one register come in threes of equal, non-zero size."""
    return len(counts) % 3 == 0 and min(counts) > 0 and len(set(counts)) == 1


def register_count(modules, module, cache):
    if module not in cache:
        cache[module] = sum(
            register_count(modules, cell, cache) if cell in modules
            else int(bool(REGISTER_CELL.match(cell)))
            for cell, _ in modules.get(module, []))
    return cache[module]


def instance_paths(modules, module, parent):
    """Yield (path, module, parent path) of every module instance under module."""
    for cell, name in modules.get(module, []):
        if cell in modules:
            path = (parent + "." if parent else "") + name.lstrip("\\")
            yield path, cell, parent
            yield from instance_paths(modules, cell, path)


def routed_registers(path):
    """Return the instance names of the registers of a flat netlist."""
    names = []
    for match in re.finditer(r"^\s*(\S+)\s+(\\\S+|[\w$.\[\]]+)\s*\(", open(path).read(), re.M):
        if REGISTER_CELL.match(match.group(1)):
            names.append(match.group(2).lstrip("\\"))
    return names


def routed_check(modules, top, families, routed):
    """Count each copy's registers in the flat routed netlist by its instance path."""
    registers = routed_registers(routed)
    failed = False
    for family in families:
        groups = defaultdict(list)
        for path, cell, parent in instance_paths(modules, top, ""):
            if cell == family or cell.startswith((family + "__", family + "$")):
                # The router flattens a kept module with / after its instance name
                prefixes = (path + ".", path + "/")
                groups[(copy_group(parent or top, path), family)].append(
                    sum(name.startswith(prefixes) for name in registers))
        for (parent, cell), counts in sorted(groups.items()):
            good = copies_agree(counts)
            variant = "" if cell == family else f" ({cell})"
            print(f"routed {family}{variant} under {parent}: {len(counts)} copies, registers per copy "
                  f"{sorted(set(counts))}{'' if good else ', FAIL'}")
            failed |= not good
    return failed


TIE_CELL = re.compile(r"^TIE(HI|LO)")
REPEATER_CELL = re.compile(r"^(BUF|HB|INV|CKINV|CKBUF)")
NAME = r"(\\\S+|[\w$.\[\]]+)"


def output_pins(lef_dir):
    """Return cell -> set of output pin names (buses by their base name too) from a platform's LEF files."""
    outputs = {}
    for path in sorted(Path(lef_dir).glob("*.lef")):
        cell = None
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[0] == "MACRO":
                cell = words[1]
                outputs.setdefault(cell, set())
            elif len(words) >= 2 and words[0] == "PIN":
                pin = words[1]
            elif cell and words[:2] == ["DIRECTION", "OUTPUT"]:
                outputs[cell].update((pin, pin.split("[")[0]))
    return outputs


def read_flat(path):
    """Return the instances (cell, name, {pin: net}) and input port nets of a flat netlist."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/|\(\*.*?\*\)", "", open(path).read(), flags=re.S)
    body = text.split(";", 1)[1]
    inputs = set()
    instances = []
    for statement in re.finditer(r"\s*(.*?);", body, re.S):
        words = statement.group(1).split(None, 1)
        if not words or words[0] in ("wire", "output", "inout", "endmodule", "assign"):
            continue
        if words[0] == "input":
            declaration = words[1].strip()
            bus = re.match(r"\[(\d+):(\d+)\]\s*(.*)", declaration)
            if bus:
                high, low = sorted((int(bus.group(1)), int(bus.group(2))), reverse=True)
                for name in bus.group(3).split(","):
                    inputs.update(f"{name.strip()}[{bit}]" for bit in range(low, high + 1))
            else:
                inputs.update(name.strip() for name in declaration.split(","))
            continue
        match = re.match(r"(\S+)\s+" + NAME + r"\s*\((.*)\)\s*$", statement.group(1), re.S)
        if not match:
            continue
        pins = []
        for pin, net in re.findall(r"\.(\w+)\s*\(\s*(\{[^}]*\}|\\\S+\s|[^()\s]*)\s*\)", match.group(3)):
            nets = net.strip("{} \n").split(",") if net.startswith("{") else [net]
            pins.extend((pin, bit.strip()) for bit in nets)
        instances.append((match.group(1), match.group(2).lstrip("\\"), pins))
    return instances, inputs


def shared_drivers(modules, top, families, routed, lef_dir):
    """Check that no tie cell and no logic of one copy reaches another copy of its group.

    A driver's reach follows buffers and inverters. What the RTL itself hands to every copy
    (ports, logic outside the copies, the clock, and each copy's registers, which the others
    vote with) reaches several copies by design, so it is counted but passes, and so do the
    repeaters on its way."""
    outputs = output_pins(lef_dir)
    if not outputs:
        print(f"routed shared drivers: no LEF files in {lef_dir}, FAIL")
        return True
    instances, inputs = read_flat(routed)

    # Copy of each instance, by group
    groups = defaultdict(list)
    for family in families:
        for path, cell, parent in instance_paths(modules, top, ""):
            if cell == family or cell.startswith((family + "__", family + "$")):
                groups[(family, parent or top)].append(path)
    copy_of = {}
    for group, paths in groups.items():
        prefixes = [(path + ".", path + "/") for path in paths]
        for cell, name, _ in instances:
            for index, prefix in enumerate(prefixes):
                if name.startswith(prefix):
                    copy_of.setdefault(name, {})[group] = index

    driver = {}
    loads = defaultdict(list)
    unknown = set()
    for cell, name, pins in instances:
        if cell not in outputs:
            unknown.add(cell)
        for pin, net in pins:
            if not net:
                continue
            if pin in outputs.get(cell, ()):
                driver[net] = (cell, name)
            else:
                loads[net].append((cell, name, pin))
    if unknown:
        print(f"routed shared drivers: cells without LEF pins: {' '.join(sorted(unknown))}, FAIL")
        return True

    # Repeaters pass their input on, so a driver reaches what its repeaters reach
    repeater_output = {name: net for net, (cell, name) in driver.items() if REPEATER_CELL.match(cell)}
    reach_cache = {}

    def reach(net, depth=0):
        if net in reach_cache:
            return reach_cache[net]
        found = set()
        for cell, name, pin in loads.get(net, []):
            for group, index in copy_of.get(name, {}).items():
                found.add((group, index))
            if name in repeater_output and depth < 64:
                found |= reach(repeater_output[name], depth + 1)
        reach_cache[net] = found
        return found

    def clock_only(net, depth=0):
        """True where every load, past repeaters, is a clock pin."""
        for cell, name, pin in loads.get(net, []):
            if name in repeater_output and depth < 64:
                if not clock_only(repeater_output[name], depth + 1):
                    return False
            elif pin != "CLK":
                return False
        return True

    failed = False
    findings = defaultdict(lambda: defaultdict(int))
    for net in set(loads) | set(driver):
        copies = reach(net)
        spread = {group for group, _ in copies
                  if len({index for other, index in copies if other == group}) > 1}
        if not spread:
            continue
        cell, name = driver.get(net, (None, None))
        if cell and REPEATER_CELL.match(cell):
            continue
        for group in spread:
            if re.match(r"^\d+'[bh]", net):
                kind = "constant nets without a tie cell"
            elif cell is None:
                kind = "input ports" if net in inputs else "undriven nets"
            elif TIE_CELL.match(cell):
                kind = "tie cells"
            elif group in copy_of.get(name, {}):
                kind = "registers of one copy" if REGISTER_CELL.match(cell) else "logic cells of one copy"
            elif clock_only(net):
                kind = "clock roots"
            else:
                kind = "cells outside the copies"
            findings[group][kind] += 1

    for group in sorted(groups):
        family, parent = group
        counts = findings.get(group, {})
        failing = ("tie cells", "logic cells of one copy", "undriven nets", "constant nets without a tie cell")
        passing = ("input ports", "cells outside the copies", "clock roots", "registers of one copy")
        bad = sum(counts.get(kind, 0) for kind in failing)
        common = ", ".join(f"{counts[kind]} {kind}" for kind in passing if counts.get(kind))
        shared = ", ".join(f"{counts[kind]} {kind}" for kind in failing if counts.get(kind))
        print(f"routed drivers of {family} under {parent}: {'none' if not bad else shared} shared between copies"
              f"{'' if not bad else ', FAIL'}; common inputs from {common or 'nothing'}")
        failed |= bool(bad)
    return failed


def main():
    arguments = sys.argv[1:]
    routed = None
    if "--routed" in arguments:
        position = arguments.index("--routed")
        routed = arguments[position + 1]
        del arguments[position:position + 2]
    netlist, top, required = arguments[0], arguments[1], arguments[2] == "required"
    families = arguments[3:]
    modules = read_netlist(netlist)
    used = instantiated_modules(top, Path(__file__).resolve().parent.parent / "rtl")
    cache = {}
    failed = False

    for family in families:
        members = {name for name in modules
                   if name == family or name.startswith((family + "__", family + "$"))}
        # Copies of one register share a parent and a parameter set, so each parameter set is
        # counted on its own. A kept copy's module name ends in $N when synthesis uniquifies it.
        groups = defaultdict(list)
        for parent, instances in modules.items():
            for cell, name in instances:
                if cell in members:
                    groups[(copy_group(parent, name), family)].append(
                        register_count(modules, cell, cache))
        if not groups and family not in used:
            print(f"{family}: not instantiated under {top}")
            continue
        if not groups:
            print(f"{family}: no copies in the netlist of {top}")
            failed |= required
            continue
        for (parent, cell), counts in sorted(groups.items()):
            good = copies_agree(counts)
            variant = "" if cell == family else f" ({cell})"
            print(f"{family}{variant} in {parent}: {len(counts)} copies, registers per copy "
                  f"{sorted(set(counts))}{'' if good else ', FAIL'}")
            failed |= not good

    if routed:
        failed |= routed_check(modules, top, families, routed)
        lef_dir = Path(os.environ.get("FLOW_HOME", "/nonexistent")) / "platforms" / "asap7" / "lef"
        failed |= shared_drivers(modules, top, families, routed, lef_dir)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
