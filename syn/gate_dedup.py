#!/usr/bin/env python3
# ============================================================================
# gate_dedup.py : merge identical modules of a hierarchical netlist
# ============================================================================

# The slang frontend gives every instance its own module, named after its
# hierarchical path, so a netlist of repeated units holds one copy of the
# same gates per instance. Modules whose gates and submodules match are
# merged here, so that Verilator reads and compiles their code once.
# Instances that synthesis maps to different gates stay apart, so some units
# keep more than one copy. A merged module is named after its unit with
# _netlist appended, to keep it apart from the RTL names.

import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^module (\S+)")
REFERENCE = re.compile(r"^(\s*)(\\\S+\$\S+)(\s.*)$")
ATTRIBUTE = re.compile(r"\(\*.*?\*\)\s*")


def read_modules(path):
    modules = {}
    order = []
    name = None
    with open(path) as netlist:
        for line in netlist:
            line = ATTRIBUTE.sub("", line.rstrip("\n"))
            if name is None:
                match = HEADER.match(line)
                if match:
                    name = match.group(1)
                    header = line[match.end():]
                    body = [header]
                continue
            body.append(line)
            if line.startswith("endmodule"):
                modules[name] = body
                order.append(name)
                name = None
    return modules, order


def base_name(name):
    return name.lstrip("\\").split("$", 1)[0]


def merge(modules):
    # Module references of each body, by line
    references = {}
    for name, body in modules.items():
        references[name] = [
            (index, match.group(2))
            for index, line in enumerate(body)
            if (match := REFERENCE.match(line)) and match.group(2) in modules
        ]

    # Merge bottom up until no module changes its name
    mapping = {name: name for name in modules}
    while True:
        groups = defaultdict(list)
        for name, body in modules.items():
            key = list(body)
            for index, reference in references[name]:
                key[index] = key[index].replace(reference, mapping[reference], 1)
            groups[(base_name(name), "\n".join(key))].append(name)

        counts = defaultdict(int)
        for base, _ in groups:
            counts[base] += 1
        numbers = defaultdict(int)
        update = {}
        for (base, _), names in sorted(groups.items(), key=lambda item: min(item[1])):
            if "$" not in names[0]:
                canonical = names[0]
            elif counts[base] == 1:
                canonical = f"{base}_netlist"
            else:
                canonical = f"{base}_netlist_{numbers[base]}"
                numbers[base] += 1
            for name in names:
                update[name] = canonical
        if update == mapping:
            return mapping
        mapping = update


def main():
    source, target = sys.argv[1:3]
    modules, order = read_modules(source)
    mapping = merge(modules)

    written = set()
    with open(target, "w") as netlist:
        for name in order:
            canonical = mapping[name]
            if canonical in written:
                continue
            written.add(canonical)
            body = modules[name]
            netlist.write(f"module {canonical}{body[0]}\n")
            for line in body[1:]:
                match = REFERENCE.match(line)
                if match and match.group(2) in mapping:
                    line = match.group(1) + mapping[match.group(2)] + match.group(3)
                netlist.write(line + "\n")

    print(f"{len(order)} modules merged into {len(written)}")


if __name__ == "__main__":
    main()
