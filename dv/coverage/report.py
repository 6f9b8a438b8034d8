#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[2]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# data files of every run group that the figures must include
HIT_BUFFER_GROUPS = {
    "default": "top-default-",
    "lite": "top-lite-",
    "units": "unit-",
}
HIT_BUFFER_UNITS = ("unit-admission-", "unit-bank-", "unit-matcher-", "unit-scrubber-", "unit-output")

# test plan items and the cover properties that count them
HIT_BUFFER_PLAN = [
    ("trigger landing on a crossing as it expires", ["trigger_on_expiring_crossing"]),
    ("back-to-back triggers with overlapping windows", ["back_to_back_overlapping_windows"]),
    ("scrub correction meets a read of the word", ["correction_meets_read"]),
    ("scrub correction meets a release of the word", ["correction_meets_release"]),
    ("crossing-counter wrap", ["write_pointer_wrap", "trigger_pointer_wrap", "expiry_pointer_wrap"]),
    ("quota change while the pool is full", ["quota_change_pool_full"]),
    ("reset in mid-traffic", ["reset_with_column_record", "reset_with_trigger_queued", "reset_with_word_waiting"]),
    (
        "every port in the first cycle after reset",
        ["after_reset_column", "after_reset_trigger", "after_reset_output_credit", "after_reset_apb"],
    ),
    (
        "every port in the first cycle with ready high",
        ["ready_rise_column", "ready_rise_trigger", "ready_rise_output_credit", "ready_rise_apb"],
    ),
    ("both channels backlogged, service share taken", ["service_share_taken_cover"]),
    (
        "each quarantine cause",
        [
            "quarantine_admission_list_word",
            "quarantine_release_list_word",
            "quarantine_reader_list_word",
            "quarantine_walk_link_word",
            "quarantine_pop_link_word",
            "quarantine_scrub_link_word",
            "quarantine_free_list_register",
            "quarantine_scrubbed_slot",
            "quarantine_free_count_mismatch",
        ],
    ),
    ("rebuild start and end", ["rebuild_started", "rebuild_ended"]),
]

CLUSTER_GROUPS = {
    "default": "cluster-default-",
    "lite": "cluster-lite-",
    "units": "cluster-unit-",
}
CLUSTER_UNITS = ("cluster-unit-finder-",)
CLUSTER_PLAN = [
    ("sender ready rising late, and falling in mid-event", ["in_ready_rises_late", "in_ready_falls_mid_event"]),
    ("word sent without a credit", ["word_without_credit"]),
    ("events of no records, of 64 and past 64", ["empty_event", "full_context", "overflow_event_closed"]),
    ("raw records", ["raw_record"]),
    ("event cut by a header or a fall of ready", ["event_cut", "empty_field_sent"]),
    ("requests that meet", ["handover_while_filling", "header_waits_for_context", "overflow_waits_for_emitter"]),
    ("mode change under traffic", ["mode_to_bypass", "mode_to_compressed", "mode_change_waits"]),
    ("upsets in buffers, stores and register copies",
     ["receiver_parity_error", "store_parity_error", "vote_disagreement"]),
    ("format errors and output credits past 8", ["format_error", "output_credit_past_eight"]),
    ("service word beside a waiting event word", ["service_beside_event_word"]),
    ("reset in mid-traffic", ["reset_mid_traffic"]),
    ("every port in the first cycle after reset", ["after_reset_apb", "after_reset_output_credit", "after_reset_input_word"]),
]

BLOCKS = {
    "hit_buffer": {
        "design": "rtl/khb.f",
        "checkers": "rtl/khb_checkers.f",
        "groups": HIT_BUFFER_GROUPS,
        "units": HIT_BUFFER_UNITS,
        "plan": HIT_BUFFER_PLAN,
        "exclusions": "dv/coverage/exclusions.txt",
    },
    "cluster": {
        "design": "rtl/khb_cluster.f",
        "checkers": "rtl/khb_cluster_checkers.f",
        "groups": CLUSTER_GROUPS,
        "units": CLUSTER_UNITS,
        "plan": CLUSTER_PLAN,
        "exclusions": "dv/coverage/cluster_exclusions.txt",
    },
}

BRANCH_LINE_KINDS = ("if", "elsif", "else", "case")


class Failure(Exception):
    pass


def listed(list_file):
    path = REPOSITORY / list_file
    if not path.exists():
        raise Failure(f"file list {list_file} is missing")
    lines = (line.split("//")[0].strip() for line in path.read_text().splitlines())
    return [line for line in lines if line and not line.startswith(("#", "-", "+"))]


def read_points(data_file):
    points = []
    with data_file.open(errors="replace") as stream:
        header = stream.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise Failure(f"{data_file.name}: not a Verilator coverage file")
        for number, line in enumerate(stream, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                raise Failure(f"{data_file.name}:{number}: line not understood")
            fields = dict(re.findall("\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
            if not {"f", "l", "t"} <= fields.keys():
                raise Failure(f"{data_file.name}:{number}: point without file, line or type")
            points.append((fields, int(match.group(2))))
    if not points:
        raise Failure(f"{data_file.name}: no coverage points")
    return points


def span(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


class Measure:
    def __init__(self):
        self.lines = defaultdict(int)
        self.branches = defaultdict(int)

    def add(self, source, fields, count):
        kind = fields["t"]
        comment = re.sub(r"\d+$", "", fields.get("o", ""))
        if kind not in ("line", "branch"):
            return
        for line in span(fields):
            self.lines[(source, line)] += count
        if kind == "branch" or comment in BRANCH_LINE_KINDS:
            self.branches[(source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count

    def figures(self, excluded, sources=None):
        def keep(key):
            return (key[0], key[1]) not in excluded and (sources is None or key[0] in sources)

        lines = [count for key, count in self.lines.items() if keep(key)]
        branches = [count for key, count in self.branches.items() if keep(key)]
        return (sum(1 for count in lines if count), len(lines), sum(1 for count in branches if count), len(branches))


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure_text(figures):
    line_hit, line_total, branch_hit, branch_total = figures
    return (
        f"lines {line_hit:5d}/{line_total:<5d} {percent(line_hit, line_total):6.2f}%   "
        f"branches {branch_hit:5d}/{branch_total:<5d} {percent(branch_hit, branch_total):6.2f}%"
    )


def read_exclusions(path, design, design_list, measure):
    if not path.exists():
        raise Failure(f"exclusion file {path.relative_to(REPOSITORY)} is missing")
    excluded = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or not parts[2].strip():
            raise Failure(f"exclusion {number}: needs a file, a line and a reason")
        source, line = parts[0], parts[1]
        if source not in design:
            raise Failure(f"exclusion {number}: {source} is not a design file of {design_list}")
        if not line.isdigit() or not 1 <= int(line) <= len((REPOSITORY / source).read_text().splitlines()):
            raise Failure(f"exclusion {number}: {source} has no line {line}")
        if (source, int(line)) not in measure.lines:
            raise Failure(f"exclusion {number}: {source}:{line} carries no coverage point")
        excluded[(source, int(line))] = parts[2].strip()
    return excluded


def report(block, data_folder, exclusion_file, uncovered_file):
    failures = []
    design = listed(block["design"])
    checkers = listed(block["checkers"])
    groups_of_block = block["groups"]
    for source in design + checkers:
        if not (REPOSITORY / source).exists():
            raise Failure(f"source {source} is missing")

    # the folder holds the data of every block, and each run group names its block
    data_files = sorted(data_folder.glob("*.dat")) if data_folder.is_dir() else []
    data_files = [path for path in data_files if path.name.startswith(tuple(groups_of_block.values()))]
    if not data_files:
        raise Failure(f"no coverage data of {block['design']} in {data_folder}")
    for group, prefix in list(groups_of_block.items()) + [(name, name) for name in block["units"]]:
        if not any(path.name.startswith(prefix) for path in data_files):
            raise Failure(f"no coverage data from the {group.rstrip('-')} runs")

    # data older than a source was taken from other sources
    newest_source = max((REPOSITORY / source).stat().st_mtime for source in design + checkers)
    stale = [path.name for path in data_files if path.stat().st_mtime < newest_source]
    if stale:
        raise Failure(f"{len(stale)} data files are older than the sources, first {stale[0]}")

    merged = Measure()
    groups = {group: Measure() for group in groups_of_block}
    covers = defaultdict(lambda: defaultdict(int))
    for data_file in data_files:
        group = next(group for group, prefix in groups_of_block.items() if data_file.name.startswith(prefix))
        for fields, count in read_points(data_file):
            path = Path(fields["f"])
            try:
                source = path.resolve().relative_to(REPOSITORY).as_posix()
            except ValueError:
                raise Failure(f"{data_file.name}: source {path} is outside this repository") from None
            if not (REPOSITORY / source).exists():
                raise Failure(f"{data_file.name}: source {source} is missing")
            if fields["t"] == "user":
                if source in checkers:
                    covers[(source, fields.get("o", ""))][group] += count
                continue
            if source in design:
                merged.add(source, fields, count)
                groups[group].add(source, fields, count)

    # a module made only of instances and continuous assignments has nothing that Verilator counts
    structural = []
    for source in design:
        text = (REPOSITORY / source).read_text()
        if not re.search(r"^\s*module\b", text, re.MULTILINE):
            continue
        if not re.search(r"\balways(_ff|_comb|_latch)?\b", text):
            structural.append(source)
            continue
        if not any(key[0] == source for key in merged.lines):
            failures.append(f"{source} has no coverage points in the data")

    excluded = read_exclusions(exclusion_file, design, block["design"], merged)

    print(f"coverage of the design files of {block['design']}")
    print()
    for source in structural:
        print(f"  {source} holds no always block, so it has no line or branch to count")
    if structural:
        print()
    print("per file, all runs merged")
    for source in sorted({key[0] for key in merged.lines}):
        print(f"  {source:42s} {figure_text(merged.figures(excluded, {source}))}")
    print()
    print("per unit, all runs merged")
    units = defaultdict(set)
    for source in {key[0] for key in merged.lines}:
        units[Path(source).parent.name].add(source)
    for unit in sorted(units):
        print(f"  {unit:42s} {figure_text(merged.figures(excluded, units[unit]))}")
    print()
    print("per run group")
    for group, measure in groups.items():
        print(f"  {group:42s} {figure_text(measure.figures(excluded))}")
    print()
    if excluded:
        print(f"exclusions ({exclusion_file.relative_to(REPOSITORY)})")
        for (source, line), reason in sorted(excluded.items()):
            print(f"  {source}:{line}  {reason}")
        print()

    # cover properties of the bound checkers
    declared = {}
    for source in checkers:
        for label in re.findall(r"(\w+)\s*:\s*cover\s+property", (REPOSITORY / source).read_text()):
            declared[(source, label)] = True
    print("cover points                                                      default    lite   units   total")
    for key in sorted(set(declared) | set(covers)):
        counts = covers.get(key, {})
        total = sum(counts.values())
        print(
            f"  {Path(key[0]).stem + '.' + key[1]:62s} {counts.get('default', 0):7d} "
            f"{counts.get('lite', 0):7d} {counts.get('units', 0):7d} {total:7d}"
        )
        if key not in covers:
            failures.append(f"cover point {key[1]} of {key[0]} has no count in the data")
        elif total == 0:
            failures.append(f"cover point {key[1]} of {key[0]} was never hit")
    print()
    print("test plan cover points")
    totals = defaultdict(int)
    for (source, label), counts in covers.items():
        totals[label] += sum(counts.values())
    for item, labels in block["plan"]:
        print(f"  {item}")
        for label in labels:
            if label not in totals:
                failures.append(f"test plan cover point {label} does not exist")
            print(f"    {label:60s} {totals.get(label, 0):7d}")
    print()

    # unreached lines and branches for the reader
    with uncovered_file.open("w") as stream:
        for source, line in sorted(key for key, count in merged.lines.items() if not count):
            if (source, line) not in excluded:
                stream.write(f"line {source}:{line}\n")
        for source, line, column, comment in sorted(key for key, count in merged.branches.items() if not count):
            if (source, line) not in excluded:
                stream.write(f"branch {source}:{line}:{column} {comment}\n")

    line_hit, line_total, branch_hit, branch_total = merged.figures(excluded)
    print(f"total {figure_text((line_hit, line_total, branch_hit, branch_total))}")
    print(f"unreached lines and branches are listed in {uncovered_file}")
    if percent(line_hit, line_total) < LINE_TARGET:
        failures.append(f"line coverage {percent(line_hit, line_total):.2f}% is below {LINE_TARGET}%")
    if percent(branch_hit, branch_total) < BRANCH_TARGET:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.2f}% is below {BRANCH_TARGET}%")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="hit_buffer")
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path)
    parser.add_argument("--uncovered", type=Path, required=True)
    arguments = parser.parse_args()
    block = BLOCKS[arguments.block]
    exclusions = arguments.exclusions or REPOSITORY / block["exclusions"]
    try:
        failures = report(block, arguments.data.resolve(), exclusions.resolve(), arguments.uncovered)
    except Failure as failure:
        failures = [str(failure)]
    for failure in failures:
        print(f"FAIL: {failure}")
    print("coverage " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
