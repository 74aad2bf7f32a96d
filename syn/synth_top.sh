#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# synth_top.sh : whole-design synthesis, one process per unit instance
# -----------------------------------------------------------------------------
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-build}
out=$build/synth/dh_top
parts=$out/parts
stash=$out/mapped
jobs=${SYNTH_JOBS:-3}
from=${SYNTH_FROM:-split}
dry_run=${DRY_RUN:-0}
export DH_SYNTH_TOP=dh_top BUILD=$build TMPDIR=${TMPDIR:-/tmp}

cd "$root"
mkdir -p "$out"

# DRY_RUN=1 prints the yosys commands and runs none of them
run_yosys() {  # stage log [part]
  local settings=("DH_SYNTH_STAGE=$1")
  if [[ -n ${3:-} ]]; then
    settings+=("DH_SYNTH_PART=$3")
  fi
  if [[ $dry_run == 1 ]]; then
    echo "dry run: ${settings[*]} yosys -q -l $2 -c syn/synth.tcl"
    return 0
  fi
  env "${settings[@]}" yosys -q -l "$2" -c syn/synth.tcl
}

run_stage() {  # stage log
  if ! run_yosys "$1" "$2"; then
    echo "synth_top: stage $1 failed, see $2"
    exit 1
  fi
}

# =============================================================================
# Checksums
# =============================================================================
# A part's checksum covers its split output and the mapping recipe, so an edit
# of the recipe maps every part again.
part_sum() {  # part
  sha256sum "$parts/$1.il" syn/synth.tcl syn/abc_map.script | cut -d" " -f1
}

# The netlist is kept when it was mapped from exactly the current split output
is_current() {  # part
  [[ -s $parts/$1.v && -f $parts/$1.v.sum ]] && cmp -s "$parts/$1.il.sum" "$parts/$1.v.sum"
}

map_part() {  # part
  local part=$1
  if [[ $dry_run == 1 ]]; then
    run_yosys map "$parts/$part.log" "$part"
    return
  fi
  rm -f "$parts/$part.v" "$parts/$part.v.sum"
  run_yosys map "$parts/$part.log" "$part" || return 1
  cp "$parts/$part.il.sum" "$parts/$part.v.sum"
}
export -f run_yosys map_part
export parts dry_run

# =============================================================================
# Split
# =============================================================================
# SYNTH_FROM=map or join takes up a stopped run from the parts already written.
case $from in
  split | map | join) ;;
  *) echo "synth_top: unknown stage $from"; exit 1 ;;
esac
start=$SECONDS
if [[ $from == split ]]; then
  # The split starts from an empty parts folder, so the netlists wait aside
  # with the checksums they were mapped from.
  if [[ -d $parts ]]; then
    mkdir -p "$stash"
    find "$parts" -maxdepth 1 \( -name '*.v' -o -name '*.v.sum' \) -exec mv -f {} "$stash"/ \;
  fi
  run_stage split "$out/split.log"
  if [[ $dry_run != 1 ]]; then
    echo "synth_top: split into $(wc -l < "$parts/manifest.txt") parts ($((SECONDS - start)) s)"
  fi
fi

# The longest mappings start first, so the tracker table does not come last.
mapfile -t order < <(awk '
  BEGIN { n = split("dh_mshr dh_arb dh_data dh_tag dh_port dh_evict dh_csr dh_snp", units)
          for (i = 1; i <= n; i++) rank[units[i]] = i }
  { print ($3 in rank ? rank[$3] : n + 1), $1 }' "$parts/manifest.txt" | sort -n -s -k1,1 | cut -d" " -f2)

if [[ $from == split ]]; then
  for part in "${order[@]}"; do
    part_sum "$part" > "$parts/$part.il.sum"
    for file in "$part.v" "$part.v.sum"; do
      if [[ -f $stash/$file ]]; then
        mv -f "$stash/$file" "$parts/"
      fi
    done
  done
  rm -rf "$stash"
fi

# =============================================================================
# Map the changed parts largest first
# =============================================================================
failed=0
if [[ $from != join ]]; then
  kept=()
  changed=()
  for part in "${order[@]}"; do
    if [[ ! -f $parts/$part.il.sum ]]; then
      part_sum "$part" > "$parts/$part.il.sum"
    fi
    if is_current "$part"; then
      kept+=("$part")
    else
      changed+=("$part")
    fi
  done
  echo "synth_top: kept ${#kept[@]} parts: ${kept[*]:-none}"
  echo "synth_top: mapping ${#changed[@]} parts: ${changed[*]:-none}"
  if (( ${#changed[@]} )); then
    # shellcheck disable=SC2016
    printf '%s\n' "${changed[@]}" |
      xargs -P "$jobs" -I{} bash -c 'map_part "$1"' _ {} || failed=1
  fi
fi

if [[ $dry_run == 1 ]]; then
  run_stage join "$out/yosys.log"
  exit 0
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
echo "synth_top: ${#order[@]} parts have their netlists, mapped with $jobs processes ($((SECONDS - start)) s)"

# =============================================================================
# Join
# =============================================================================
run_stage join "$out/yosys.log"
rm -f "$out"/asap7sc7p5t_*.lib
echo "synth_top: joined ($((SECONDS - start)) s)"
