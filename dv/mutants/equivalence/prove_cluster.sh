#!/usr/bin/env bash
# Proves a mutant of the cluster compressor equivalent to the original with eqy, in both builds.
# Usage: dv/mutants/equivalence/prove_cluster.sh M56
set -euo pipefail
root="$(cd "$(dirname "$0")/../../.." && pwd)"
id="$1"
row="$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")"
[ -n "$row" ] || { echo "no mutant $id"; exit 1; }
file="$(cut -f3 <<< "$row")"
line="$(cut -f4 <<< "$row")"

# unit under proof
package="$root/rtl/common/khb_pkg.sv $root/rtl/cluster/khb_cluster_pkg.sv $root/rtl/common/khb_tmr_reg.sv"
interfaces="$root/rtl/interfaces"
cluster="$root/rtl/cluster"
# An extra generate pass indexes past the end of an array, which slang otherwise rejects.
options="-Wno-error=index-oob"
case "$file" in
  rtl/cluster/khb_cluster_rx.sv)
    top=khb_cluster_rx_flat
    sources="$package $cluster/khb_cluster_word_if.sv $interfaces/khb_stream_if.sv"
    ;;
  rtl/cluster/khb_cluster_emitter.sv)
    top=khb_cluster_emitter_flat
    sources="$package $cluster/khb_cluster_context_if.sv $cluster/khb_cluster_overflow_if.sv"
    sources="$sources $cluster/khb_cluster_field_if.sv"
    ;;
  rtl/cluster/khb_cluster_finder.sv)
    # The store is left as the same black box on both sides, so only its ports are compared,
    # because its 1,280 words mapped to flip-flops would give tens of thousands of partitions.
    top=khb_cluster_finder_flat
    sources="$package $cluster/khb_cluster_fill_if.sv $cluster/khb_cluster_context_if.sv"
    sources="$sources $root/rtl/common/khb_ram_1r1w.sv"
    options="$options --blackboxed-module khb_ram_1r1w"
    ;;
  *)
    echo "$id: no flat wrapper for $file"
    exit 1
    ;;
esac

# A mutant that changes a register's value only where the register is never read leaves that
# register unmatched. Both sides then start it from its reset value and PDR proves the outputs
# equal over every run.
unmatched=""
initialized=""
case "$id" in
  M60)
    unmatched="*walk*"
    initialized="w:u_emitter.u_walk.copy"
    ;;
esac

work="$(mktemp -d)"
trap 'rm -rf "$work"' EXIT
cp "$root/$file" "$work/gold.sv"
python3 - "$work" "$line" "$(cut -f6 <<< "$row")" "$(cut -f7 <<< "$row")" <<'PY'
import sys
work, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(f"{work}/gold.sv").read().splitlines(keepends=True)
if line > len(lines) or lines[line - 1].strip() != old:
    found = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit("line gone")
    line = found[0]
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new + "\n"
open(f"{work}/gate.sv", "w").writelines(lines)
PY

flat="$root/dv/mutants/equivalence/$top.sv"
for triplicate in 1 0; do
  name="${id}_t${triplicate}"
  {
    for side in gold gate; do
      echo "[$side]"
      echo "read_slang $options -G TRIPLICATE=$triplicate $sources $work/$side.sv $flat --top $top"
      echo "prep -top $top"
      echo "flatten"
      echo "memory_map"
      [ -z "$initialized" ] || echo "setundef -zero -init $initialized"
      echo
    done
    if [ -n "$unmatched" ]; then
      echo "[match *]"
      echo "gold-nomatch $unmatched"
      echo "gate-nomatch $unmatched"
      echo
    fi
    # A partition that sat does not finish in 20 s, such as the finder's seed table, goes to abc pdr.
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 2"
    echo "timeout 20"
    echo
    echo "[strategy pdr]"
    echo "use sby"
    echo "engine abc pdr"
  } > "$work/$name.eqy"
  (cd "$work" && TMPDIR=/tmp eqy -j "${EQY_JOBS:-2}" -f "$name.eqy" > "$name.log" 2>&1) || {
    tail -n 20 "$work/$name.log"
    exit 1
  }
  grep -q "Successfully proved designs equivalent" "$work/$name.log" || {
    tail -n 20 "$work/$name.log"
    exit 1
  }
  echo "$id: proved equivalent to the original by eqy with TRIPLICATE=$triplicate"
done
