#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "khb"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    try:
        return path.read_text()
    except OSError:
        raise ReportError(f"missing {path}")


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except ValueError:
        raise ReportError(f"unparsed {path}")
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def synth_cells(path):
    counts = re.findall(r"^\s*(\d+)\s+[\d.Ee+-]+\s+cells$", read_text(path), re.MULTILINE)
    if len(counts) != 1:
        raise ReportError(f"expected one cell count in {path}, found {len(counts)}")
    return int(counts[0])


def route_violations(log_path, metrics_path, report_path):
    counts = re.findall(r"Number of violations = (\d+)\.", read_text(log_path))
    if not counts:
        raise ReportError(f"no violation count in {log_path}")
    metric = read_metric(metrics_path, "detailedroute__route__drc_errors")
    if int(counts[-1]) != metric:
        raise ReportError(f"{log_path} gives {counts[-1]} violations, its metrics {metric}")
    read_text(report_path)
    return metric


def corner_report(path):
    lines = [line.strip() for line in read_text(path).splitlines()]
    if not lines or lines[0] != "time unit 1ps":
        raise ReportError(f"unexpected time unit in {path}")
    slack = {}
    nets = None
    for line in lines[1:]:
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        routing = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if corner:
            try:
                values = (float(corner.group(2)), float(corner.group(3)))
            except ValueError:
                raise ReportError(f"unparsed line in {path}: {line}")
            # a corner without a timed path reports an infinite slack
            if any(abs(value) > 1e6 for value in values):
                raise ReportError(f"no timed path at corner {corner.group(1)} in {path}")
            slack[corner.group(1)] = values
        elif routing:
            nets = (int(routing.group(1)), int(routing.group(2)))
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
    if sorted(slack) != sorted(CORNERS):
        raise ReportError(f"corners {sorted(slack)} in {path}, expected {list(CORNERS)}")
    if nets is None or nets[0] == 0:
        raise ReportError(f"no net count in {path}")
    return slack, nets[1]


def unit_row(work, unit):
    logs = work / unit / "logs" / PLATFORM / NICKNAME / unit
    reports = work / unit / "reports" / PLATFORM / NICKNAME / unit
    cells = synth_cells(reports / "synth_stat.txt")
    area = read_metric(logs / "6_report.json", "finish__design__instance__area")
    drc = route_violations(logs / "5_2_route.log", logs / "5_2_route.json", reports / "5_route_drc.rpt")
    slack, unrouted = corner_report(reports / "6_corner_slack.rpt")
    return cells, area, slack, drc, unrouted


def top_report(path):
    lines = [line.strip() for line in read_text(path).splitlines()]
    if len(lines) < 2 or lines[0] != "time unit 1ps" or not lines[1].startswith("parasitics "):
        raise ReportError(f"unexpected head of {path}")
    parasitics = lines[1].split(" ", 1)[1]
    slack = {}
    groups = []
    for line in lines[2:]:
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        group = re.fullmatch(r"group (\w+) (setup|hold) (\S+) (\S+) (\d+) (\S+) (\S+) (\S+)", line)
        try:
            if corner:
                values = (float(corner.group(2)), float(corner.group(3)))
                if any(abs(value) > 1e6 for value in values):
                    raise ReportError(f"no timed path at corner {corner.group(1)} in {path}")
                slack[corner.group(1)] = values
            elif group:
                groups.append(group.groups()[:4] + (int(group.group(5)), float(group.group(6))) + group.groups()[6:])
            else:
                raise ReportError(f"unparsed line in {path}: {line}")
        except ValueError:
            raise ReportError(f"unparsed line in {path}: {line}")
    if sorted(slack) != sorted(CORNERS):
        raise ReportError(f"corners {sorted(slack)} in {path}, expected {list(CORNERS)}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if not any(group[:2] == (corner, check) for group in groups):
                raise ReportError(f"no {check} path at corner {corner} in {path}")
    return parasitics, slack, groups


# the whole block, with the worst groups of paths whose ends lie in different units
def top_main(work, name, count):
    reports = work / name / "reports" / PLATFORM / NICKNAME / name
    try:
        cells = synth_cells(reports / "synth_stat.txt")
        parasitics, slack, groups = top_report(reports / "khb_top_slack.rpt")
    except ReportError as error:
        print(f"{name}: fail: {error}")
        return 1

    misses = []
    lines = [f"{name}: {cells} cells after synthesis, slack in ps on the parasitics of {parasitics}"]
    lines.append(f"{'corner':<8}{'setup':>10}{'hold':>10}")
    for corner in CORNERS:
        setup, hold = slack[corner]
        lines.append(f"{corner:<8}{setup:>10.1f}{hold:>10.1f}")
        misses += [f"{corner} {check}" for check, value in (("setup", setup), ("hold", hold)) if value < 0]

    lines.append("")
    lines.append("worst groups across units, by the units of the start and end points")
    lines.append(f"{'corner':<8}{'check':<7}{'from':<16}{'to':<16}{'endpoints':>10}{'slack':>10}  worst path")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            across = [group for group in groups
                      if group[:2] == (corner, check) and (group[2] != group[3] or group[2] == "port")]
            for group in sorted(across, key=lambda group: group[5])[:count]:
                lines.append(f"{corner:<8}{check:<7}{group[2]:<16}{group[3]:<16}{group[4]:>10}{group[5]:>10.1f}"
                             f"  {group[6]} -> {group[7]}")

    print("\n".join(lines))
    print("result: " + ("miss " + ", ".join(misses) if misses else "pass"))
    return 1 if misses else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path, help="folder with one flow folder per unit")
    parser.add_argument("--top", help="flow folder of the whole block, reported instead of the units")
    parser.add_argument("--groups", type=int, default=8, help="groups across units listed per corner and check")
    parser.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    if arguments.top:
        return top_main(arguments.work, arguments.top, arguments.groups)
    if not arguments.units:
        parser.error("name the units or give --top")

    header = f"{'unit':<16}{'cells':>8}{'area um2':>10}"
    for corner in CORNERS:
        header += f"{corner + ' setup':>10}{corner + ' hold':>9}"
    lines = [header + f"{'drc':>5}{'unrouted':>10}  result"]

    failed = False
    for unit in arguments.units:
        try:
            cells, area, slack, drc, unrouted = unit_row(arguments.work, unit)
        except ReportError as error:
            lines.append(f"{unit:<16}fail: {error}")
            failed = True
            continue
        misses = []
        line = f"{unit:<16}{cells:>8}{area:>10.0f}"
        for corner in CORNERS:
            setup, hold = slack[corner]
            line += f"{setup:>10.1f}{hold:>9.1f}"
            if setup < 0:
                misses.append(f"{corner} setup")
            if hold < 0:
                misses.append(f"{corner} hold")
        if drc:
            misses.append("drc")
        if unrouted:
            misses.append("unrouted")
        lines.append(line + f"{drc:>5}{unrouted:>10}  " + ("miss " + ", ".join(misses) if misses else "pass"))
        failed = failed or bool(misses)

    print("\n".join(lines))
    print("cells after synthesis, area of the placed instances, slack in ps on extracted parasitics")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
