#!/usr/bin/env python3
"""Cut a gatesyn netlist down to one unit and the top's wiring.

box_units.py NETLIST REF TOP OUT: the instances that the reference REF holds
as black boxes become instances of the same boxes in the netlist's top, named
as REF names them, and their modules are left out, so eqcheck compares them at
their pins. Every instance of the top that is a box in REF must be found in
the netlist with a module of the same unit. With --units it lists the units
of the netlist's top that can be boxed. With --apart it writes one unit as a
top of its own, with what it reaches.
"""
import re
import sys


def unit(name):
    return re.split(r"__|\$", name.lstrip("\\"))[0]


def main(netlist_path, ref_path, top, out_path):
    # Box instances of the reference: instance name -> box module
    ref = open(ref_path).read()
    boxes_path = ref_path + ".boxes"
    box_modules = set(re.findall(r"^module\s+(\S+?)\s*[(#;]", open(boxes_path).read(), re.M))
    if not box_modules:
        sys.exit(f"no box modules in {boxes_path}")
    boxed = {}
    for module, instance in re.findall(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", ref, re.M):
        if module in box_modules:
            boxed[instance.lstrip("\\")] = module
    if not boxed:
        sys.exit(f"no box instances in {ref_path}")

    # Split the netlist into modules
    text = open(netlist_path).read()
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*\(.*?^endmodule\s*$", text, re.M | re.S):
        modules[match.group(1).lstrip("\\")] = match.group(0)
    if top not in modules:
        sys.exit(f"top {top} not in {netlist_path}")

    # Rename the boxed instances of the top
    found = set()

    def rename(match):
        module, instance = match.group(2), match.group(3)
        name = instance.lstrip("\\").strip()
        if name not in boxed:
            return match.group(0)
        if unit(module) != unit(boxed[name]):
            sys.exit(f"instance {name}: {module} in the netlist, box {boxed[name]} in the reference")
        found.add(name)
        return f"{match.group(1)}{boxed[name]} {instance}{match.group(4)}"

    top_text = re.sub(r"^(\s*)(\\\S+|[\w$]+)\s+(\\\S+ |[A-Za-z_][\w$]*)(\s*\()", rename,
                      modules[top], flags=re.M)
    missing = sorted(set(boxed) - found)
    if missing:
        sys.exit(f"box instances not found in the netlist's top: {', '.join(missing)}")

    # Keep the top and what it reaches through instances that are not boxes
    keep = []
    pending = [top]
    while pending:
        name = pending.pop()
        if name in keep:
            continue
        keep.append(name)
        body = top_text if name == top else modules[name]
        for module in re.findall(r"^\s*(\\\S+|[\w$]+)\s+(?:\\\S+ |[A-Za-z_][\w$]*)\s*\(", body, re.M):
            module = module.lstrip("\\")
            if module in modules and module not in keep:
                pending.append(module)
    with open(out_path, "w") as out:
        for name in keep:
            out.write((top_text if name == top else modules[name]) + "\n\n")
    print(f"{len(found)} box instances, {len(keep)} modules kept")
    return 0


def list_units(netlist_path, top):
    """Units of the netlist's top: the modules of its instances that it
    defines, but for those also used inside another module, which stay part
    of the top's own logic, since a box takes every instance of a module."""
    text = open(netlist_path).read()
    instance = r"^\s*(\\\S+|[\w$]+)\s+(?:\\\S+ |[A-Za-z_][\w$]*)\s*\("
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*\(.*?^endmodule", text, re.M | re.S):
        modules[match.group(1).lstrip("\\")] = match.group(0)
    if top not in modules:
        sys.exit(f"top {top} not in {netlist_path}")

    def children(name):
        return {unit(module) for module in re.findall(instance, modules[name], re.M)
                if module.lstrip("\\") in modules}

    inner = set().union(*(children(name) for name in modules if name != top))
    print(" ".join(sorted(children(top) - inner)))
    return 0


def apart(netlist_path, name, out_path):
    """One unit and the modules below it. The unit must have one instance in
    the netlist and a module without a parameter suffix, so that its RTL with
    the default parameters is the golden."""
    text = open(netlist_path).read()
    instance = r"^\s*(\\\S+|[\w$]+)\s+(?:\\\S+ |[A-Za-z_][\w$]*)\s*\("
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*\(.*?^endmodule\s*$", text, re.M | re.S):
        modules[match.group(1).lstrip("\\")] = match.group(0)
    copies = [module for body in modules.values() for module in re.findall(instance, body, re.M)
              if unit(module) == name]
    if copies != [name]:
        sys.exit(f"{name} is not one instance of a module of that name: {', '.join(copies) or 'none'}")
    keep = []
    pending = [name]
    while pending:
        module = pending.pop()
        if module in keep:
            continue
        keep.append(module)
        for child in re.findall(instance, modules[module], re.M):
            child = child.lstrip("\\")
            if child in modules and child not in keep:
                pending.append(child)
    with open(out_path, "w") as out:
        for module in keep:
            out.write(modules[module] + "\n\n")
    print(f"{name} apart, {len(keep)} modules kept")
    return 0


if __name__ == "__main__":
    if len(sys.argv) == 4 and sys.argv[1] == "--units":
        sys.exit(list_units(sys.argv[2], sys.argv[3]))
    if len(sys.argv) == 5 and sys.argv[1] == "--apart":
        sys.exit(apart(*sys.argv[2:]))
    if len(sys.argv) != 5:
        sys.exit("usage: box_units.py NETLIST REF TOP OUT | box_units.py --units NETLIST TOP"
                 " | box_units.py --apart NETLIST UNIT OUT")
    sys.exit(main(*sys.argv[1:]))
