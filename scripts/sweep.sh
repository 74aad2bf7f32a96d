#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# sweep.sh : one top-level test over a range of seeds
# -----------------------------------------------------------------------------
# [config:]test first last, e.g. small:random_mixed 100 199
set -u
cd "$(dirname "$0")/.."
if [ $# -ne 3 ]; then
  echo "usage: $0 [config:]test first_seed last_seed"
  exit 2
fi
target=$1
first=$2
last=$3
parallel=${SWEEP_JOBS:-2}
set --
# shellcheck source=run_tests.sh
source scripts/run_tests.sh

cfg=default
test_name=$target
if [[ $target == *:* ]]; then
  cfg=${target%%:*}
  test_name=${target#*:}
fi

# =============================================================================
# Build
# =============================================================================
# The default build shares the folder of make top, so either one reuses the other
out=$build/top
gargs=()
if [ "$cfg" != default ]; then
  out=$build/$cfg
  head=$(param_rows | awk -v c="$cfg" '$1 == c' | cut -d'|' -f1)
  if [ -z "$head" ]; then
    echo "no configuration $cfg in dv/tests/params.txt"
    exit 2
  fi
  read -r -a gargs <<<"$(echo "$head" | cut -d' ' -f2-)"
fi

# rebuilt only when a source is newer than the simulator
if [ ! -x "$out/sim" ] || [ -n "$(find rtl dv -newer "$out/sim" \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) | head -1)" ]; then
  echo "building $cfg into $out"
  if ! build_tb "$out" "${gargs[@]}"; then
    echo "build failed, see $out/build.log"
    exit 1
  fi
fi

# =============================================================================
# Runs
# =============================================================================
prefix=
[ "$cfg" != default ] && prefix=$cfg:
mkdir -p "$out/sweep"
for ((seed = first; seed <= last; seed++)); do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  run_sim "$prefix$test_name/$seed" "$out/sim" "$out/sweep/$test_name.$seed.log" \
    "+TEST=$test_name" "+SEED=$seed" &
done
wait

# =============================================================================
# Summary
# =============================================================================
# a listed known failure counts as a failure here
passed=$(grep -lx pass "$results"/* 2>/dev/null | wc -l)
total=$((last - first + 1))
rm -rf "$work"
echo "$prefix$test_name seeds $first to $last: $passed of $total passed, $((total - passed)) failed"
[ "$passed" -eq "$total" ]
