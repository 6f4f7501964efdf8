#!/usr/bin/env python3
"""Copies a routed netlist for the equivalence checker without its tap, filler and decap cells."""
import re
import sys

PHYSICAL = re.compile(r"^\s*((?:TAPCELL|FILLER|DECAP)\w*)\s+(\\\S+|\w+)\s*\(([^;]*)\)\s*;\s*$", re.M)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: equiv_netlist.py ROUTED.v OUT.v")
    with open(sys.argv[1]) as source:
        text = source.read()
    removed = {}
    for match in PHYSICAL.finditer(text):
        # A cell with a connection would carry logic, so it stays and the checker judges it.
        if match.group(3).strip():
            sys.exit(f"equiv_netlist: {match.group(1)} {match.group(2)} has connections")
        removed[match.group(1)] = removed.get(match.group(1), 0) + 1
    text = PHYSICAL.sub("", text)
    with open(sys.argv[2], "w") as out:
        out.write(text)
    for cell, count in sorted(removed.items()):
        print(f"removed {count} {cell}")


if __name__ == "__main__":
    main()
