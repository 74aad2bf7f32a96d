#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# synth_top.sh : whole-design synthesis, one process per unit instance
# -----------------------------------------------------------------------------
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-build}
out=$build/synth/dh_top
parts=$out/parts
jobs=${SYNTH_JOBS:-3}
from=${SYNTH_FROM:-split}
export DH_SYNTH_TOP=dh_top BUILD=$build TMPDIR=${TMPDIR:-/tmp}

cd "$root"
mkdir -p "$out"

run_stage() {
  local stage=$1 log=$2
  if ! DH_SYNTH_STAGE=$stage yosys -q -l "$log" -c syn/synth.tcl; then
    echo "synth_top: stage $stage failed, see $log"
    exit 1
  fi
}

# =============================================================================
# Split, map the parts largest first, join
# =============================================================================
# SYNTH_FROM=map or join takes up a stopped run from the parts already written.
case $from in
  split | map | join) ;;
  *) echo "synth_top: unknown stage $from"; exit 1 ;;
esac
start=$SECONDS
if [[ $from == split ]]; then
  run_stage split "$out/split.log"
  echo "synth_top: split into $(wc -l < "$parts/manifest.txt") parts ($((SECONDS - start)) s)"
fi

# The longest mappings start first, so the tracker table does not come last.
mapfile -t order < <(awk '
  BEGIN { n = split("dh_mshr dh_arb dh_data dh_tag dh_port dh_evict dh_csr dh_snp", units)
          for (i = 1; i <= n; i++) rank[units[i]] = i }
  { print ($3 in rank ? rank[$3] : n + 1), $1 }' "$parts/manifest.txt" | sort -n -s -k1,1 | cut -d" " -f2)
failed=0
if [[ $from != join ]]; then
  rm -f "$parts"/*.v
  printf '%s\n' "${order[@]}" |
    xargs -P "$jobs" -I{} env DH_SYNTH_STAGE=map DH_SYNTH_PART={} \
      yosys -q -l "$parts/{}.log" -c syn/synth.tcl || failed=1
fi
for part in "${order[@]}"; do
  if [[ ! -s $parts/$part.v ]]; then
    echo "synth_top: part $part has no netlist, see $parts/$part.log"
    failed=1
  fi
done
if (( failed )); then
  exit 1
fi
echo "synth_top: ${#order[@]} parts mapped with $jobs processes ($((SECONDS - start)) s)"

run_stage join "$out/yosys.log"
rm -f "$out"/asap7sc7p5t_*.lib
echo "synth_top: joined ($((SECONDS - start)) s)"
