#!/usr/bin/env python3
# Equivalence partitions of a netlist with kept units
#
# equiv_split.py units NETLIST TOP
# equiv_split.py split NETLIST REF_TOP TOP OUT_DIR
#
# NETLIST is the synthesized netlist with the units kept as modules. The first
# form prints the source module of each unit that the top instantiates. In the
# second, REF_TOP is the reference of the top level with these units as black
# boxes (gatesyn ref --blackbox). It writes OUT_DIR/net_top.v, the netlist's
# top module with each unit instance renamed to its box in the reference, and
# OUT_DIR/net_MODULE.v for each kept module, and prints one line per unit
# instance:
#   INSTANCE NETLIST_MODULE UNIT [PARAMETER=VALUE ...]
import re
import sys

MODULE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^(\s*)(\S+)\s+(\\\S+\s|[A-Za-z_]\w*)\s*\(\s*$")
VARIANT = re.compile(r"(__[0-9a-f]+)?(\$\d+)?$")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$")
PARAMETER = re.compile(r"\.(\w+)\((\d+)'([hdb])([0-9a-fA-F_]+)\)")


def plain(name):
    return name.strip().lstrip("\\")


def modules(path):
    """Split a netlist into its modules, as lists of lines."""
    found = {}
    name = None
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                found[name] = []
            if name is not None:
                found[name].append(line)
                if line.startswith("endmodule"):
                    name = None
    return found


def parameters(text):
    values = []
    for name, _, base, digits in PARAMETER.findall(text):
        value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base])
        values.append(f"{name}={value}")
    return values


def units(netlist, top):
    netlist_modules = modules(netlist)
    if top not in netlist_modules:
        sys.exit(f"equiv_split.py: no module {top} in {netlist}")
    found = set()
    for line in netlist_modules[top]:
        match = INSTANCE.match(line)
        if match and match.group(2) in netlist_modules:
            found.add(VARIANT.sub("", match.group(2)))
    print("\n".join(sorted(found)))


def split(netlist, ref_top, top, out_dir):
    # Read the boxes of the reference and the parameters behind each name
    boxes = {}
    with open(ref_top + ".boxes") as handle:
        for line in handle:
            match = BOX_NOTE.match(line)
            if match:
                boxes[match.group(1)] = (match.group(2), parameters(match.group(3)))
            match = MODULE.match(line)
            if match and match.group(1) not in boxes:
                boxes[match.group(1)] = (match.group(1), [])

    # Find the box type of each unit instance in the reference
    ref_types = {}
    with open(ref_top) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(2) in boxes:
                ref_types[plain(match.group(3))] = match.group(2)

    # Rename the unit instances of the netlist's top to their boxes
    netlist_modules = modules(netlist)
    if top not in netlist_modules:
        sys.exit(f"equiv_split.py: no module {top} in {netlist}")
    plan = []
    top_lines = []
    for line in netlist_modules[top]:
        match = INSTANCE.match(line)
        if match and match.group(2) in netlist_modules:
            instance = plain(match.group(3))
            if instance not in ref_types:
                sys.exit(f"equiv_split.py: {instance} is no black box of the reference")
            box = ref_types.pop(instance)
            unit, values = boxes[box]
            plan.append(" ".join([instance, match.group(2), unit] + values))
            line = f"{match.group(1)}{box} {match.group(3)}(\n"
        top_lines.append(line)
    if ref_types:
        sys.exit(f"equiv_split.py: units missing from the netlist: {' '.join(sorted(ref_types))}")

    # Write the top and each kept module alone
    with open(f"{out_dir}/net_top.v", "w") as handle:
        handle.writelines(top_lines)
    for entry in plan:
        module = entry.split()[1]
        with open(f"{out_dir}/net_{module.replace('$', '_')}.v", "w") as handle:
            handle.writelines(netlist_modules[module])
    print("\n".join(plan))


if __name__ == "__main__":
    if len(sys.argv) == 4 and sys.argv[1] == "units":
        units(*sys.argv[2:])
    elif len(sys.argv) == 6 and sys.argv[1] == "split":
        split(*sys.argv[2:])
    else:
        sys.exit("usage: equiv_split.py units NETLIST TOP | split NETLIST REF_TOP TOP OUT_DIR")
