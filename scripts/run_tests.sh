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
  local name=$1 status=$2 log=$3
  if [ "$status" = pass ]; then
    echo "PASS  $name"
    echo pass >"$results/$(echo "$name" | tr '/:' '__')"
  elif is_known "$name"; then
    echo "KNOWN $name (listed known failure; log $log)"
    echo known >"$results/$(echo "$name" | tr '/:' '__')"
  else
    echo "FAIL  $name (log $log)"
    echo fail >"$results/$(echo "$name" | tr '/:' '__')"
  fi
}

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
  if "$out/sim" +verilator+rand+reset+2 >"$out/run.log" 2>&1 &&
     grep -q "TEST PASSED" "$out/run.log"; then
    record "unit:$unit" pass "$out/run.log"
  else
    record "unit:$unit" fail "$out/run.log"
  fi
}

# =============================================================================
# Top-level tests
# =============================================================================
run_top() {
  local out=$build/top list=dv/tests/list.txt
  mkdir -p "$out"
  if ! verilator "${vflags[@]}" --top-module tb_top -f rtl/dh_top.f -f rtl/dh_chk.f -f dv/tb/files.f \
       -Mdir "$out" -o sim >"$out/build.log" 2>&1; then
    while read -r name seed _; do
      [ -n "$name" ] && record "$name/$seed" fail "$out/build.log"
    done < <(sed 's/[[:space:]]*#.*//;/^$/d' "$list")
    return
  fi
  while read -r name seed args; do
    [ -z "$name" ] && continue
    [ -n "$only" ] && [ "$name" != "$only" ] && continue
    (
      log=$out/$name.$seed.log
      # shellcheck disable=SC2086
      if timeout 900 "$out/sim" "+TEST=$name" "+SEED=$seed" +verilator+rand+reset+2 $args \
           >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
        record "$name/$seed" pass "$log"
      else
        record "$name/$seed" fail "$log"
      fi
    ) &
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  done < <(sed 's/[[:space:]]*#.*//;/^$/d' "$list")
  wait
}

# =============================================================================
# Reduced configurations
# =============================================================================
run_params() {
  local params=dv/tests/params.txt
  [ -f "$params" ] || return 0
  while IFS='|' read -r head tests; do
    local cfg gargs out
    cfg=$(echo "$head" | awk '{print $1}')
    gargs=$(echo "$head" | cut -d' ' -f2-)
    [ -z "$cfg" ] || [ "$cfg" = default ] && continue
    out=$build/$cfg
    mkdir -p "$out"
    # shellcheck disable=SC2086
    if ! verilator "${vflags[@]}" --top-module tb_top $gargs -f rtl/dh_top.f -f rtl/dh_chk.f \
         -f dv/tb/files.f -Mdir "$out" -o sim >"$out/build.log" 2>&1; then
      record "$cfg" fail "$out/build.log"
      continue
    fi
    for t in ${tests//,/ }; do
      (
        name=${t%%:*} seed=${t#*:} log=$out/${t%%:*}.${t#*:}.log
        if timeout 900 "$out/sim" "+TEST=$name" "+SEED=$seed" +verilator+rand+reset+2 \
             >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
          record "$cfg:$name/$seed" pass "$log"
        else
          record "$cfg:$name/$seed" fail "$log"
        fi
      ) &
      while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    done
    wait
  done < <(sed 's/[[:space:]]*#.*//;/^$/d' "$params")
}

case $mode in
  unit)
    if [ -n "$only" ]; then run_unit "$only"; else
      for f in dv/unit/*/files.f; do
        run_unit "$(basename "$(dirname "$f")")" &
        while [ "$(jobs -rp | wc -l)" -ge $(((jobs + 1) / 2)) ]; do wait -n; done
      done
      wait
    fi ;;
  top) run_top ;;
  params) run_params ;;
  all)
    for f in dv/unit/*/files.f; do
      run_unit "$(basename "$(dirname "$f")")" &
      while [ "$(jobs -rp | wc -l)" -ge $(((jobs + 1) / 2)) ]; do wait -n; done
    done
    wait
    run_top
    run_params ;;
  *) echo "usage: $0 unit|top|params|all [name]"; exit 2 ;;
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
