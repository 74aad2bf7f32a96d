#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_tests.sh : build and run unit and top-level tests
# -----------------------------------------------------------------------------
set -u
mode=${1:-all}
only=${2:-}
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
vflags=(--binary --timing --assert -Wall --x-initial unique --x-assign unique
        -O2 --output-split 20000 -j "$jobs")
known=dv/tests/known_fail.txt
results=$(mktemp -d)

is_known() { [ -f "$known" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known"); }

record() {  # name status log
  local name=$1 status=$2 log=$3 word=$2
  [ "$status" = fail ] && is_known "$name" && word=known
  case $word in
    pass) echo "PASS  $name" ;;
    known) echo "KNOWN $name (listed known failure; log $log)" ;;
    *) echo "FAIL  $name (log $log)" ;;
  esac
  echo "$word" >"$results/$(echo "$name" | tr '/:' '__')"
}

# One simulation of a built testbench; a run past the wall-clock limit says so
run_sim() {  # label sim log plusargs...
  local label=$1 sim=$2 log=$3 status
  shift 3
  timeout 900 "$sim" "$@" +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    record "$label" pass "$log"
  elif [ $status -eq 124 ]; then
    record "$label" fail "$log, wall-clock time-out"
  else
    record "$label" fail "$log"
  fi
}

# Top-level testbench build, with -G overrides for other configurations
build_tb() {  # out gargs...
  local out=$1
  shift
  mkdir -p "$out"
  verilator "${vflags[@]}" --top-module tb_top +define+DH_RAM_BACKDOOR "$@" -f rtl/dh_top.f -f rtl/dh_chk.f \
    -f dv/tb/files.f -Mdir "$out" -o sim >"$out/build.log" 2>&1
}

throttle() { while [ "$(jobs -rp | wc -l)" -ge "$1" ]; do wait -n; done; }

# =============================================================================
# Unit tests
# =============================================================================
run_unit() {
  local unit=$1 dir=dv/unit/$1 out=$build/unit/$1 extra=() top=tb_$1
  mkdir -p "$out"
  [ -f "$dir/top" ] && top=$(cat "$dir/top")
  [ -f "$dir/extra_args.txt" ] && mapfile -t extra < <(sed 's/[[:space:]]*#.*//;/^$/d' "$dir/extra_args.txt")
  if ! verilator "${vflags[@]}" -j 2 --top-module "$top" -f "$dir/files.f" "${extra[@]}" \
       -Mdir "$out" -o sim >"$out/build.log" 2>&1; then
    record "unit:$unit" fail "$out/build.log"
    return
  fi
  run_sim "unit:$unit" "$out/sim" "$out/run.log"
}

run_units() {
  for f in dv/unit/*/files.f; do
    run_unit "$(basename "$(dirname "$f")")" &
    throttle $(((jobs + 1) / 2))
  done
  wait
}

# =============================================================================
# Top-level tests
# =============================================================================
run_top() {
  local out=$build/top list=dv/tests/list.txt
  if ! build_tb "$out"; then
    while read -r name seed _; do
      [ -n "$name" ] && record "$name/$seed" fail "$out/build.log"
    done < <(sed 's/[[:space:]]*#.*//;/^$/d' "$list")
    return
  fi
  while read -r name seed args; do
    [ -z "$name" ] && continue
    [ -n "$only" ] && [ "$name" != "$only" ] && continue
    # shellcheck disable=SC2086
    run_sim "$name/$seed" "$out/sim" "$out/$name.$seed.log" "+TEST=$name" "+SEED=$seed" $args &
    throttle "$jobs"
  done < <(sed 's/[[:space:]]*#.*//;/^$/d' "$list")
  wait
}

# =============================================================================
# Reduced configurations
# =============================================================================
# only, if given, is config:test, e.g. wide:high_ports_only
run_params() {
  local params=dv/tests/params.txt
  [ -f "$params" ] || return 0
  while IFS='|' read -r head tests; do
    local cfg out
    cfg=$(echo "$head" | awk '{print $1}')
    [ -z "$cfg" ] || [ "$cfg" = default ] && continue
    [ -n "$only" ] && [ "$cfg" != "${only%%:*}" ] && continue
    out=$build/$cfg
    # shellcheck disable=SC2046
    if ! build_tb "$out" $(echo "$head" | cut -d' ' -f2-); then
      record "$cfg" fail "$out/build.log"
      continue
    fi
    for t in ${tests//,/ }; do
      [ -n "$only" ] && [ "${t%%:*}" != "${only#*:}" ] && continue
      run_sim "$cfg:${t%%:*}/${t#*:}" "$out/sim" "$out/${t%%:*}.${t#*:}.log" "+TEST=${t%%:*}" "+SEED=${t#*:}" &
      throttle "$jobs"
    done
    wait
  done < <(sed 's/[[:space:]]*#.*//;/^$/d' "$params")
}

case $mode in
  unit) if [ -n "$only" ]; then run_unit "$only"; else run_units; fi ;;
  top) run_top ;;
  params) run_params ;;
  all)
    run_units
    run_top
    run_params ;;
  *) echo "usage: $0 unit|top|params|all [name | config:test]"; exit 2 ;;
esac

passed=$(grep -lx pass "$results"/* 2>/dev/null | wc -l)
failed=$(grep -lx fail "$results"/* 2>/dev/null | wc -l)
knownf=$(grep -lx known "$results"/* 2>/dev/null | wc -l)
rm -rf "$results"
[ "$knownf" -gt 0 ] && echo "$knownf known failures (listed in $known)"
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
