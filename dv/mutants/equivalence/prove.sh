#!/usr/bin/env bash
# Proves a mutant of khb_scrub_audit equivalent to the original with eqy.
# Usage: dv/mutants/equivalence/prove.sh M33
set -euo pipefail
root="$(cd "$(dirname "$0")/../../.." && pwd)"
id="$1"
row="$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")"
[ -n "$row" ] || { echo "no mutant $id"; exit 1; }
file="$(cut -f3 <<< "$row")"
line="$(cut -f4 <<< "$row")"
[ "$file" = "rtl/scrubber/khb_scrub_audit.sv" ] || { echo "$id is not in khb_scrub_audit"; exit 1; }

work="$(mktemp -d)"
trap 'rm -rf "$work"' EXIT
cp "$root/$file" "$work/gold.sv"
python3 - "$work" "$line" "$(cut -f6 <<< "$row")" "$(cut -f7 <<< "$row")" <<'PY'
import sys
work, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(f"{work}/gold.sv").read().splitlines(keepends=True)
if lines[line - 1].strip() != old:
    sys.exit("line gone")
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new + "\n"
open(f"{work}/gate.sv", "w").writelines(lines)
PY

sources="$root/rtl/common/khb_pkg.sv $root/rtl/interfaces/khb_audit_if.sv"
flat="$root/dv/mutants/equivalence/khb_scrub_audit_flat.sv"
cat > "$work/$id.eqy" <<EQY
[gold]
read_slang $sources $work/gold.sv $flat --top khb_scrub_audit_flat
prep -top khb_scrub_audit_flat
flatten
memory_map

[gate]
read_slang $sources $work/gate.sv $flat --top khb_scrub_audit_flat
prep -top khb_scrub_audit_flat
flatten
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc yices
EQY
cd "$work"
TMPDIR=/tmp eqy -f "$id.eqy" > eqy.log 2>&1 || { tail -n 20 eqy.log; exit 1; }
grep -q "Successfully proved designs equivalent" eqy.log || { tail -n 20 eqy.log; exit 1; }
echo "$id: proved equivalent to the original by eqy"
