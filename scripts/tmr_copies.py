#!/usr/bin/env python3
"""Count the register copies under the TMR copy modules of a netlist.

  tmr_copies.py NETLIST TOP required|optional FAMILY... [--routed FLAT_NETLIST]

With --routed, the copies found in the hierarchical NETLIST are counted again
in the flat routed netlist of the same top, by the instance path of each copy.
"""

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
                groups[copy_group(parent or top, path)].append(
                    sum(name.startswith(prefixes) for name in registers))
        for parent, counts in sorted(groups.items()):
            good = copies_agree(counts)
            print(f"routed {family} under {parent}: {len(counts)} copies, registers per copy "
                  f"{sorted(set(counts))}{'' if good else ', FAIL'}")
            failed |= not good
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
        groups = defaultdict(list)
        for parent, instances in modules.items():
            for cell, name in instances:
                if cell in members:
                    groups[copy_group(parent, name)].append(register_count(modules, cell, cache))
        if not groups and family not in used:
            print(f"{family}: not instantiated under {top}")
            continue
        if not groups:
            print(f"{family}: no copies in the netlist of {top}")
            failed |= required
            continue
        for parent, counts in sorted(groups.items()):
            good = copies_agree(counts)
            print(f"{family} in {parent}: {len(counts)} copies, registers per copy {sorted(set(counts))}"
                  f"{'' if good else ', FAIL'}")
            failed |= not good

    if routed:
        failed |= routed_check(modules, top, families, routed)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
