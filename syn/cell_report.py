#!/usr/bin/env python3
import argparse
import json
import sys

from tmr_check import CheckError, flop_outputs

MACRO_PREFIX = "fake"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True, help="yosys stat -json of the mapped design")
    parser.add_argument("--liberty", required=True, nargs="+")
    parser.add_argument("--output", required=True)
    parser.add_argument("--top", default="khb_top")
    arguments = parser.parse_args()

    try:
        flops = flop_outputs(arguments.liberty)
        with open(arguments.stat) as handle:
            modules = json.load(handle)["modules"]
    except (CheckError, OSError, ValueError, KeyError) as error:
        print(f"cell report: {error}", file=sys.stderr)
        return 1

    unit_mark = f"${arguments.top}."
    rows = []
    for name, module in modules.items():
        name = name.lstrip("\\")
        if unit_mark in name:
            unit = name.split(unit_mark, 1)[1]
        elif name == arguments.top:
            unit = f"{arguments.top} (glue)"
        else:
            continue
        counts = module.get("num_cells_by_type", {})
        macros = sum(count for cell, count in counts.items() if cell.startswith(MACRO_PREFIX))
        flip_flops = sum(count for cell, count in counts.items() if cell in flops)
        cells = sum(count for cell, count in counts.items()
                    if not cell.startswith(MACRO_PREFIX) and not cell.lstrip("\\").startswith("khb_"))
        rows.append((unit, cells, flip_flops, macros))

    if not rows or sum(row[1] for row in rows) == 0:
        print("cell report: no mapped cells found", file=sys.stderr)
        return 1

    lines = [f"{'unit':<22}{'cells':>8}{'flip-flops':>12}{'macros':>8}"]
    for unit, cells, flip_flops, macros in sorted(rows):
        lines.append(f"{unit:<22}{cells:>8}{flip_flops:>12}{macros:>8}")
    totals = [sum(row[column] for row in rows) for column in (1, 2, 3)]
    lines.append(f"{'total':<22}{totals[0]:>8}{totals[1]:>12}{totals[2]:>8}")
    text = "\n".join(lines)
    with open(arguments.output, "w") as handle:
        handle.write(text + "\n")
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
