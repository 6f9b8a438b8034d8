#!/usr/bin/env python3
import argparse
import gzip
import json
import re
import sys
from collections import defaultdict

REGISTER_MODULE = "khb_tmr_reg$"

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
NET = r"(\\\S+ (?:\[\d+\])?|[A-Za-z_][\w$]*(?:\[\d+\])?)"
ASSIGN = re.compile(rf"^\s*assign\s+{NET}\s*=\s*{NET}\s*;$")
COPY_BIT = re.compile(r"^(.*)\.copy(?:\[(\d+)\])?$")


class CheckError(Exception):
    pass


def plain(name):
    return name[1:] if name.startswith("\\") else name


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def flop_outputs(liberty_paths):
    # cell name -> output pins of every cell that holds an ff group
    outputs = {}
    for path in liberty_paths:
        cell = None
        pin = None
        sequential = False
        pins = []
        with open_text(path) as handle:
            for line in handle:
                line = line.strip()
                found = re.match(r"cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if found:
                    if cell and sequential:
                        outputs[cell] = pins
                    cell, sequential, pins = found.group(1), False, []
                    continue
                if re.match(r"ff\s*\(", line):
                    sequential = True
                found = re.match(r"pin\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if found:
                    pin = found.group(1)
                if line.startswith("direction") and "output" in line and pin:
                    pins.append(pin)
        if cell and sequential:
            outputs[cell] = pins
    if not outputs:
        raise CheckError("no flip-flop cell found in the liberty files")
    return outputs


def read_registers(path, top):
    with open(path) as handle:
        design = json.load(handle)
    registers = {}
    for name, module in design["modules"].items():
        if not name.startswith(REGISTER_MODULE):
            continue
        instance = name[len(REGISTER_MODULE):]
        if not instance.startswith(top + "."):
            raise CheckError(f"cannot place register module {name}")
        if "next" not in module["ports"] or "copy" not in module["netnames"]:
            raise CheckError(f"register module {name} has no next port or copy array")
        width = len(module["ports"]["next"]["bits"])
        stored = len(module["netnames"]["copy"]["bits"])
        registers[instance[len(top) + 1:]] = (width, stored)
    if not registers:
        raise CheckError("no khb_tmr_reg instance found in the elaborated design")
    return registers


def read_netlist(path, top):
    modules = {}
    current = None
    instance = None
    with open(path) as handle:
        for line in handle:
            found = MODULE.match(line)
            if found:
                current = {"instances": [], "aliases": defaultdict(set)}
                modules[plain(found.group(1))] = current
                continue
            if current is None:
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            found = ASSIGN.match(line)
            if found:
                left, right = plain(found.group(1).strip()), plain(found.group(2).strip())
                current["aliases"][left].add(right)
                current["aliases"][right].add(left)
                continue
            found = INSTANCE.match(line)
            if found:
                instance = {"type": plain(found.group(1)), "name": plain(found.group(2)), "pins": {}}
                current["instances"].append(instance)
                continue
            if instance is not None:
                found = PIN.match(line)
                if found:
                    instance["pins"][found.group(1)] = found.group(2).strip()
                elif line.strip() == ");":
                    instance = None
    if top not in modules:
        raise CheckError(f"module {top} not found in {path}")
    return modules


def same_net(aliases, net):
    names = {net}
    pending = [net]
    while pending:
        for other in aliases.get(pending.pop(), ()):
            if other not in names:
                names.add(other)
                pending.append(other)
    return names


def copy_drivers(modules, flops, top):
    # full net name of every copy bit -> flip-flops whose output drives it
    drivers = defaultdict(set)
    pending = [(top, "")]
    while pending:
        module_name, prefix = pending.pop()
        for instance in modules[module_name]["instances"]:
            path = prefix + instance["name"]
            if instance["type"] in modules:
                pending.append((instance["type"], path + "."))
                continue
            # A single copy that drives a port directly is named after the port, and its copy net
            # is only an alias of it.
            for pin in flops.get(instance["type"], ()):
                net = plain(instance["pins"].get(pin, ""))
                for name in same_net(modules[module_name]["aliases"], net):
                    found = COPY_BIT.match(name)
                    if found:
                        drivers[(prefix + found.group(1), found.group(2))].add(path)
    return drivers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--registers", required=True, help="yosys json of the khb_tmr_reg modules")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", required=True, nargs="+")
    parser.add_argument("--copies", required=True, type=int, choices=(1, 3))
    parser.add_argument("--top", default="khb_top")
    arguments = parser.parse_args()

    try:
        flops = flop_outputs(arguments.liberty)
        registers = read_registers(arguments.registers, arguments.top)
        drivers = copy_drivers(read_netlist(arguments.netlist, arguments.top), flops, arguments.top)
    except (CheckError, OSError, ValueError, KeyError) as error:
        print(f"tmr check: {error}", file=sys.stderr)
        return 1

    failures = []
    total_bits = 0
    total_flops = 0
    for path, (width, stored) in sorted(registers.items()):
        if stored != width * arguments.copies:
            failures.append(f"{path}: {stored} stored bits for {width} bits and {arguments.copies} copies")
            continue
        single = stored == 1
        for position in range(stored):
            key = (path, None if single else str(position))
            count = len(drivers.get(key, ()))
            if count != 1:
                failures.append(f"{path}.copy[{position}]: driven by {count} flip-flops")
        found = {key for key in drivers if key[0] == path}
        extra = found - {(path, None if single else str(position)) for position in range(stored)}
        if extra:
            failures.append(f"{path}: flip-flops on unexpected copy bits {sorted(extra)}")
        total_bits += width
        total_flops += sum(len(drivers[key]) for key in found)

    # Aliases must not let one flip-flop stand for copies that synthesis merged.
    held_bits = defaultdict(list)
    for key, paths in drivers.items():
        for path in paths:
            held_bits[path].append(key)
    for path, keys in sorted(held_bits.items()):
        if len(keys) > 1:
            failures.append(f"{path}: one flip-flop drives the copy bits {sorted(keys, key=str)}")

    for failure in failures:
        print(f"tmr check: {failure}", file=sys.stderr)
    if failures:
        return 1
    print(f"tmr check: {len(registers)} khb_tmr_reg instances, {total_bits} bits, {total_flops} flip-flops, "
          f"{arguments.copies} per bit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
