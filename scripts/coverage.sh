#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# coverage.sh : coverage builds, test runs and merged report
# -----------------------------------------------------------------------------
set -u
cd "$(dirname "$0")/.."
skip=${COVER_SKIP:-}
# shellcheck source=run_tests.sh
source scripts/run_tests.sh
cover=$build/coverage
vflags+=(--coverage-line --coverage-user --coverage-per-instance dv/coverage/coverage.vlt)
rm -rf "$cover/dat"
mkdir -p "$cover/dat"

# =============================================================================
# Builds and runs
# =============================================================================
# Every run writes its own database, named by build, test and seed
cover_config() {  # config gargs "name seed args"...
  local cfg=$1 gargs=$2 entries=() name seed args prefix=$1:
  shift 2
  # default runs keep the labels of make test, which known_fail.txt lists
  [ "$cfg" = default ] && prefix=
  for entry in "$@"; do
    read -r name seed args <<<"$entry"
    [[ " $skip " == *" $name "* ]] && continue
    entries+=("$name $seed $args +verilator+coverage+file+$cover/dat/$cfg.$name.$seed.dat")
  done
  # shellcheck disable=SC2086
  if ! build_tb "$cover/$cfg" $gargs; then
    record "$cfg" fail "$cover/$cfg/build.log"
    return
  fi
  run_list "$prefix" "$cover/$cfg" "${entries[@]}"
}

start=$SECONDS
mapfile -t tests < <(sed 's/[[:space:]]*#.*//;/^$/d' dv/tests/list.txt)
cover_config default "" "${tests[@]}" &

while IFS='|' read -r head list; do
  read -r cfg gargs <<<"$head"
  [ "$cfg" = default ] && continue
  tests=()
  for t in ${list//,/ }; do tests+=("${t%%:*} ${t#*:}"); done
  cover_config "$cfg" "$gargs" "${tests[@]}" &
done < <(sed 's/[[:space:]]*#.*//;/^$/d' dv/tests/params.txt)
wait
echo "builds and runs took $((SECONDS - start)) s"

# =============================================================================
# Merge and report
# =============================================================================
passed=$(grep -lx pass "$results"/* 2>/dev/null | wc -l)
failed=$(grep -lx fail "$results"/* 2>/dev/null | wc -l)
knownf=$(grep -lx known "$results"/* 2>/dev/null | wc -l)
rm -rf "$work"
[ "$knownf" -gt 0 ] && echo "$knownf known failures (listed in $known)"
echo "$passed passed, $failed failed${skip:+, skipped: $skip}"
dats=("$cover"/dat/*.dat)
if [ ! -f "${dats[0]}" ]; then
  echo "no coverage database was written"
  exit 1
fi
verilator_coverage --write "$cover/merged.dat" "${dats[@]}" || exit 1
rm -rf "$cover/annotated"
verilator_coverage --annotate "$cover/annotated" --annotate-min 1 "$cover/merged.dat" >/dev/null
python3 scripts/coverage_report.py "$cover/merged.dat" --missed "$cover/missed.txt" | tee "$cover/report.txt"
report=${PIPESTATUS[0]}
[ "$failed" -eq 0 ] && [ "$report" -eq 0 ]
