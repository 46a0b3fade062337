#!/usr/bin/env python3
"""Write the upset tasks of a gate-level wrapper from a flat routed netlist.

  upset_flops.py NETLIST SCOPE REGISTER COPIES SITES > INCLUDE
  upset_flops.py NETLIST SCOPE REGISTER COPIES --sweep COPY[-LAST] --slice K/N [--bits FILE] > INCLUDE

SCOPE names one copy's instance with %d for each copy index, such as
'gen_copy[%d].u_engine' or 'gen_clock[%d].gen_copy[%d].u_copy'. Copies are
numbered in the order of their indices, so the second one gives clock * 3 + copy.
Every flop of REGISTER[B] under the scope of copy C, clones included, is
listed under (C, B). Without --sweep, SITES bits of each copy are kept, spread
evenly over the register. With --sweep, slice K of N takes every N-th bit of
the swept copies (one, or a range such as 0-5) from the K-th on, so that N runs
flip every bit once. --bits writes every swept bit, one 'copy bit' pair a line.
"""

import argparse
import re
import sys
from collections import defaultdict

REGISTER_CELL = re.compile(r"^(DFF|SDF)", re.IGNORECASE)
INSTANCE = re.compile(r"^\s*([\w$]+)\s+(\\\S+|[\w$.\[\]]+)\s*\((.*?)\);", re.M | re.S)
OUTPUT_PIN = re.compile(r"\.(QN?)\s*\(\s*(\\\S+\s|[\w$]+)\s*(\[\d+\])?\s*\)")


def flop_nets(netlist, scope, register):
    """Return (copy indices, bit) -> list of (pin, net) of every flop of the register."""
    pattern = re.compile(re.escape(scope).replace("%d", r"(\d+)") + r"[./]" + re.escape(register) +
                         r"\[(\d+)\]\$")
    sites = defaultdict(list)
    for cell, name, pins in INSTANCE.findall(open(netlist).read()):
        if not REGISTER_CELL.match(cell):
            continue
        match = pattern.match(name.lstrip("\\"))
        if not match:
            continue
        output = OUTPUT_PIN.search(pins)
        if not output:
            continue
        net = output.group(2).strip()
        if net.startswith("\\"):
            net += " "
        indices = tuple(int(group) for group in match.groups())
        sites[indices[:-1], indices[-1]].append((output.group(1), net + (output.group(3) or "")))
    return sites


def case_lines(sites, widest, body):
    for (copy, bit), flops in sorted(sites.items()):
        yield f"    {copy * widest + bit}: begin"
        for _, net in flops:
            yield from body(f"u_netlist.{net}")
        yield "    end"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("scope")
    parser.add_argument("register")
    parser.add_argument("copies", type=int)
    parser.add_argument("sites", type=int, nargs="?", default=0)
    parser.add_argument("--sweep", metavar="COPY[-LAST]")
    parser.add_argument("--slice", default="0/1", metavar="K/N")
    parser.add_argument("--bits", metavar="FILE")
    args = parser.parse_args()

    found = flop_nets(args.netlist, args.scope, args.register)
    if not found:
        sys.exit(f"no flops of {args.register} under {args.scope} in {args.netlist}")
    numbers = {indices: copy for copy, indices in enumerate(sorted({key for key, _ in found}))}
    found = {(numbers[indices], bit): flops for (indices, bit), flops in found.items()}
    if len(numbers) != args.copies:
        sys.exit(f"{len(numbers)} copies of {args.register} in {args.netlist}, not {args.copies}")

    def bits_of(copy):
        return sorted(bit for flop_copy, bit in found if flop_copy == copy)

    # Every forced net slows the simulator down, so a run lists only part of the bits
    sites = {}
    if args.sweep is None:
        for copy in range(args.copies):
            bits = bits_of(copy)
            step = max(1, len(bits) / args.sites)
            for index in range(min(args.sites, len(bits))):
                bit = bits[int(index * step)]
                sites[copy, bit] = found[copy, bit]
    else:
        first, count = (int(part) for part in args.slice.split("/"))
        low, _, high = args.sweep.partition("-")
        swept = [(copy, bit) for copy in range(int(low), int(high or low) + 1) for bit in bits_of(copy)]
        for copy, bit in swept[first::count]:
            sites[copy, bit] = found[copy, bit]
        if args.bits:
            with open(args.bits, "w") as out:
                out.writelines(f"{copy} {bit}\n" for copy, bit in swept)
    if not sites:
        sys.exit(f"no upset sites kept from {args.netlist}")

    widest = 1 + max(bit for _, bit in found)
    ordered = sorted(sites)
    print(f"// Written by scripts/upset_flops.py from {args.netlist}")
    print()
    print(f"localparam int unsigned UpsetBitSpan = {widest};")
    print(f"localparam int unsigned UpsetSites = {len(ordered)};")
    print()

    for name, field in (("site_copy", 0), ("site_bit", 1)):
        print(f"function automatic int unsigned {name}(input int site);")
        print("  case (site)")
        for index, site in enumerate(ordered):
            print(f"    {index}: return {site[field]};")
        print("    default: return 0;")
        print("  endcase")
        print("endfunction")
        print()

    print("function automatic int unsigned state_flops(input int copy, input int bit_index);")
    print("  case (copy * UpsetBitSpan + bit_index)")
    for (copy, bit), flops in sorted(sites.items()):
        print(f"    {copy * widest + bit}: return {len(flops)};")
    print("    default: return 0;")
    print("  endcase")
    print("endfunction")
    print()

    print("task automatic flip_state(input int copy, input int bit_index);")
    print("  case (copy * UpsetBitSpan + bit_index)")
    for line in case_lines(sites, widest, lambda target: (
            f"      if ({target} === 1'b1) force {target} = 1'b0;",
            f"      else force {target} = 1'b1;")):
        print(line)
    print("    default: ;")
    print("  endcase")
    print("endtask")
    print()

    print("task automatic release_state(input int copy, input int bit_index);")
    print("  case (copy * UpsetBitSpan + bit_index)")
    for line in case_lines(sites, widest, lambda target: (f"      release {target};",)):
        print(line)
    print("    default: ;")
    print("  endcase")
    print("endtask")

    counts = defaultdict(int)
    clones = defaultdict(int)
    for (copy, _), flops in found.items():
        counts[copy] += 1
        clones[copy] += len(flops)
    for copy in range(args.copies):
        kept = sum(1 for site_copy, _ in sites if site_copy == copy)
        print(f"{args.register} of copy {copy}: {counts[copy]} bits in {clones[copy]} flops, "
              f"{kept} bits kept for upsets", file=sys.stderr)
    if any(counts[copy] == 0 for copy in range(args.copies)):
        sys.exit(f"a copy of {args.register} has no flops in {args.netlist}")


if __name__ == "__main__":
    main()
