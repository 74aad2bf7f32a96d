#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_tests.sh : build and run unit and top-level tests
# -----------------------------------------------------------------------------
# unit [name] | top [name] | params [config[:test]] | all
set -u
mode=${1:-all}
only=${2:-}
build=${BUILD:-build}
first_fail=${FIRST_FAIL:-0}
vflags=(--main --exe --timing --assert -Wall --x-initial unique --x-assign unique
        -O2 --output-split 20000 --output-split-cfuncs 2000)
known=dv/tests/known_fail.txt
params=dv/tests/params.txt
work=$(mktemp -d)
results=$work/results
mkdir -p "$results" "$build"

# =============================================================================
# Job slots
# =============================================================================
# shellcheck source=scripts/jobserver.sh
. "$(dirname "$0")/jobserver.sh"
jobserver_open "$work"

# objects of identical C++ files are shared between builds and mutant copies
if command -v ccache >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
  objcache=(OBJCACHE=ccache)
else
  objcache=()
fi

# =============================================================================
# Results
# =============================================================================
is_known() { [ -f "$known" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known"); }

record() {  # name status log [seconds]
  local name=$1 status=$2 log=$3 word=$2 took=${4:+ ($4 s)}
  [ "$status" = fail ] && is_known "$name" && word=known
  case $word in
    pass) echo "PASS  $name$took" ;;
    known) echo "KNOWN $name$took (listed known failure; log $log)" ;;
    *) echo "FAIL  $name$took (log $log)" ;;
  esac
  echo "$word" >"$results/$(echo "$name" | tr '/:' '__')"
  [ "$status" = pass ]
}

# One simulation of a built testbench; a run past the wall-clock limit says so
run_sim() {  # label sim log plusargs...
  local label=$1 sim=$2 log=$3 status start
  shift 3
  slot_take
  start=$SECONDS
  timeout 900 "$sim" "$@" +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  slot_give
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    record "$label" pass "$log" $((SECONDS - start))
  elif [ $status -eq 124 ]; then
    record "$label" fail "$log, wall-clock time-out" $((SECONDS - start))
  else
    record "$label" fail "$log" $((SECONDS - start))
  fi
}

# Verilate in one slot, then compile under the jobserver
build_sim() {  # out top args...
  local out=$1 top=$2 status
  shift 2
  mkdir -p "$out"
  slot_take
  {
    verilator "${vflags[@]}" --top-module "$top" "$@" -Mdir "$out" -o sim &&
      make -C "$out" -f "V$top.mk" "${objcache[@]}"
  } >"$out/build.log" 2>&1
  status=$?
  slot_give
  return $status
}

build_tb() {  # out gargs...
  local out=$1
  shift
  build_sim "$out" tb_top +define+DH_RAM_BACKDOOR "$@" -f rtl/dh_top.f -f rtl/dh_chk.f \
    -f dv/tb/files.f
}

# Runs of one build in the background, or one after another up to the first
# failing seed when FIRST_FAIL is set
run_list() {  # label_prefix out "name seed args"...
  local prefix=$1 out=$2 name seed args
  shift 2
  for entry in "$@"; do
    read -r name seed args <<<"$entry"
    if [ "$first_fail" = 1 ]; then
      # shellcheck disable=SC2086
      run_sim "$prefix$name/$seed" "$out/sim" "$out/$name.$seed.log" "+TEST=$name" "+SEED=$seed" $args ||
        break
    else
      # shellcheck disable=SC2086
      run_sim "$prefix$name/$seed" "$out/sim" "$out/$name.$seed.log" "+TEST=$name" "+SEED=$seed" $args &
    fi
  done
  wait
}

# =============================================================================
# Unit tests
# =============================================================================
run_unit() {
  local unit=$1 dir=dv/unit/$1 out=$build/unit/$1 extra=() top=tb_$1
  [ -f "$dir/top" ] && top=$(cat "$dir/top")
  [ -f "$dir/extra_args.txt" ] && mapfile -t extra < <(sed 's/[[:space:]]*#.*//;/^$/d' "$dir/extra_args.txt")
  if ! build_sim "$out" "$top" -f "$dir/files.f" "${extra[@]}"; then
    record "unit:$unit" fail "$out/build.log"
    return
  fi
  run_sim "unit:$unit" "$out/sim" "$out/run.log"
}

run_units() {
  for f in dv/unit/*/files.f; do
    run_unit "$(basename "$(dirname "$f")")" &
  done
  wait
}

# =============================================================================
# Top-level tests
# =============================================================================
run_top() {
  local out=$build/top list=dv/tests/list.txt entries=()
  mapfile -t entries < <(sed 's/[[:space:]]*#.*//;/^$/d' "$list" |
    awk -v only="$only" 'only == "" || $1 == only')
  if ! build_tb "$out"; then
    for entry in "${entries[@]}"; do
      read -r name seed _ <<<"$entry"
      record "$name/$seed" fail "$out/build.log"
    done
    return
  fi
  run_list "" "$out" "${entries[@]}"
}

# =============================================================================
# Reduced and wide configurations
# =============================================================================
# Rows of the build list without comments and blank lines
param_rows() { sed 's/[[:space:]]*#.*//;/^$/d' "$params"; }

# only, if given, is config or config:test, e.g. wide:high_ports_only
run_config() {  # head tests
  local head=$1 tests=$2 cfg out entries=() t
  cfg=$(echo "$head" | awk '{print $1}')
  out=$build/$cfg
  for t in ${tests//,/ }; do
    [[ $only == *:* ]] && [ "${t%%:*}" != "${only#*:}" ] && continue
    entries+=("${t%%:*} ${t#*:}")
  done
  # shellcheck disable=SC2046
  if ! build_tb "$out" $(echo "$head" | cut -d' ' -f2-); then
    record "$cfg" fail "$out/build.log"
    return
  fi
  run_list "$cfg:" "$out" "${entries[@]}"
}

run_params() {
  local cfg
  [ -f "$params" ] || return 0
  while IFS='|' read -r head tests; do
    cfg=$(echo "$head" | awk '{print $1}')
    [ -z "$cfg" ] || [ "$cfg" = default ] && continue
    [ -n "$only" ] && [ "$cfg" != "${only%%:*}" ] && continue
    run_config "$head" "$tests" &
  done < <(param_rows)
  wait
}

# The coverage script sources this file for its functions only
[ "${BASH_SOURCE[0]}" != "$0" ] && return 0

# The default testbench builds longest, so it starts first
case $mode in
  unit) if [ -n "$only" ]; then run_unit "$only"; else run_units; fi ;;
  top) run_top ;;
  params) run_params ;;
  all)
    run_top &
    run_params &
    run_units &
    wait ;;
  *) echo "usage: $0 unit|top|params|all [name | config[:test]]"; exit 2 ;;
esac

passed=$(grep -lx pass "$results"/* 2>/dev/null | wc -l)
failed=$(grep -lx fail "$results"/* 2>/dev/null | wc -l)
knownf=$(grep -lx known "$results"/* 2>/dev/null | wc -l)
rm -rf "$work"
[ "$knownf" -gt 0 ] && echo "$knownf known failures (listed in $known)"
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
