#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# mutants.sh : draw and run one-line RTL faults
# -----------------------------------------------------------------------------
# draw [n] [unit]  add n rows (default 30) to dv/mutants/table.tsv, half on
#                  control lines, from every unit or from one (e.g. dh_snp)
# run              apply each joined row to a copy of the tree and run its test
#                  there, or only the rows in MUTANT_IDS (e.g. "45 46")
set -u
cd "$(dirname "$0")/.."
# shellcheck source=scripts/jobserver.sh
. scripts/jobserver.sh
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
joined=${MUTANT_JOINED:-dv/mutants/joined.txt}
waived=dv/mutants/waived.txt
base=${BUILD:-build}
build=$base/mutants

# Fault operators, tried in this order on a drawn line
control_ops=('==/!=' '!=/==' '&&/||' '||/&&' "1'b1/1'b0" "1'b0/1'b1" ' < / <= ' ' > / >= ' '(!/(')
data_ops=(' + / - ' ' - / + ' ' ^ / | ' ' & / | ' ' | / & ' '<</>>' '~/')

units() { ls rtl/dh_*.sv | grep -v -e _pkg -e _chk -e dh_top -e dh_ram_ -e dh_rst_sync; }

# Files of one unit and its submodules. The ECC coders belong to dh_data.
# MUTANT_SKIP is an extended regular expression of files left out of a draw.
unit_files() {  # [unit]
  local unit=${1:-} extra='^$'
  [ "$unit" = dh_data ] && extra='^dh_ecc_'
  units | awk -F/ -v u="$unit" -v x="$extra" -v skip="${MUTANT_SKIP:-^$}" '
    { m = $NF; sub(/\.sv$/, "", m) }
    $0 ~ skip { next }
    u == "" || m == u || index(m, u "_") == 1 || m ~ x'
}

test_of() {
  case $(basename "$1" .sv) in
    dh_port*) echo unit:port ;;
    dh_arb* | dh_tag*) echo unit:pipe ;;
    dh_amo) echo unit:amo ;;
    dh_data* | dh_ecc*) echo unit:data ;;
    dh_mshr* | dh_h2drx | dh_d2hreq | dh_fifo) echo unit:mshr ;;
    dh_snp*) echo unit:snp ;;
    dh_evict*) echo unit:evict ;;
    dh_csr*) echo unit:csr ;;
    *) echo top:random_mixed ;;
  esac
}

first_op() {
  local line=$1; shift
  local op
  for op in "$@"; do
    if [[ $line == *"${op%%/*}"* ]]; then echo "$op"; return 0; fi
  done
  return 1
}

# =============================================================================
# Draw
# =============================================================================
draw() {  # [n] [unit]
  local want=${1:-30} unit=${2:-} seed=${SEED:-20261220}
  mkdir -p "$(dirname "$table")"
  [ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
  local next cand
  next=$(($(tail -n +2 "$table" | cut -f1 | sort -n | tail -n 1) + 1))
  cand=$(mktemp)
  for f in $(unit_files "$unit"); do
    awk -v f="$f" '{ t=$0; sub(/\/\/.*/, "", t);
      if (t ~ /^[[:space:]]*$/ || t ~ /^[[:space:]]*(module|import|parameter|localparam|input|output|typedef|logic|endmodule|assert|a_)/) next;
      cls = (t ~ /(if \(|case|valid|ready|state|full|empty|count|ptr|credit|grant|pick|park)/) ? "control" : "data";
      printf "%s\t%d\t%s\n", f, NR, cls }' "$f"
  done >"$cand"
  # An odd row goes to the control lines. Rows a unit's data lines cannot give
  # are drawn from its control lines in a second pass.
  local short=0 pass=0 cls
  for cls in control data control; do
    local left=$((want / 2)) f n c text op new
    pass=$((pass + 1))
    [ $pass = 1 ] && left=$(((want + 1) / 2))
    [ $pass = 3 ] && left=$short
    while IFS=$'\t' read -r f n c; do
      [ "$left" -le 0 ] && break
      text=$(sed -n "${n}p" "$f")
      if [ "$c" = control ]; then op=$(first_op "$text" "${control_ops[@]}") || continue
      else op=$(first_op "$text" "${data_ops[@]}") || continue; fi
      grep -qP "^[0-9]+\t$f\t$n\t" "$table" && continue
      new=${text/"${op%%/*}"/"${op#*/}"}
      printf '%d\t%s\t%d\t%s\t%s\t%s\t%s\n' "$next" "$f" "$n" "$c" "$text" "$new" "$(test_of "$f")" >>"$table"
      next=$((next + 1))
      left=$((left - 1))
    done < <(grep -P "\t$cls\$" "$cand" | shuf --random-source=<(yes "$seed$cls"))
    [ $pass = 2 ] && short=$left
  done
  rm -f "$cand"
}

# =============================================================================
# Run
# =============================================================================
run_one() {  # id file line class old new test
  local id=$1 f=$2 n=$3 old=$5 new=$6 test=$7
  local dir=$build/m$id at
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv sw scripts Makefile "$dir"/
  # the drawn line may have moved; find its text again
  at=$(grep -nxF -- "$old" "$f" | cut -d: -f1)
  if [ "$(echo "$at" | grep -c .)" -ne 1 ]; then
    [ "$(sed -n "${n}p" "$f")" = "$old" ] && at=$n || { echo "mutant $id: gone ($f:$n)"; return; }
  fi
  python3 - "$dir/$f" "$at" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = open(path).read().split('\n')
text[line - 1] = new
open(path, 'w').write('\n'.join(text))
PY
  # up to the first failing seed, in the job slots of this run
  (cd "$dir" && BUILD=build FIRST_FAIL=1 scripts/run_tests.sh "${test%%:*}" "${test#*:}" >run.log 2>&1)
  # the verdict needs the logs only; the objects of a copy take hundreds of megabytes
  find "$dir/build" -type f ! -name '*.log' -delete 2>/dev/null
  # any failing seed kills; a build error or a wall-clock time-out decides nothing
  if grep -q "build.log)" "$dir/run.log"; then
    echo "mutant $id ($f:$at): does not build"
    find "$dir/build" -name build.log -exec tail -n 5 {} + >"$dir/build_tail.txt" 2>/dev/null
  elif grep -q "^FAIL .*wall-clock time-out" "$dir/run.log" || ! grep -q "^\(PASS\|FAIL\) " "$dir/run.log"; then
    echo "mutant $id ($f:$at): undecided, time-out"
  elif grep -q "^FAIL " "$dir/run.log"; then
    echo "mutant $id ($f:$at): killed by $test"
  elif grep -q "^$id[[:space:]]" "$waived" 2>/dev/null; then
    echo "mutant $id ($f:$at): survived $test, waived"
  elif [ -f "dv/mutants/m$id.eqy" ] && prove "$id" "$dir"; then
    echo "mutant $id ($f:$at): survived $test, equivalent by eqy"
  elif grep -qx "mutant:$id" <(sed 's/[[:space:]]*#.*//' dv/tests/known_fail.txt); then
    echo "mutant $id ($f:$at): survived $test, listed as known"
  else
    echo "mutant $id ($f:$at): SURVIVED $test"
  fi
}

# Equivalence of a surviving row, proved by eqy in one job slot against the
# unmutated tree. The row's .eqy file reads gold/ and rtl/ of the copy.
prove() {  # id dir
  local id=$1 dir=$2 here=$PWD status
  cp -r rtl "$dir/gold"
  exec 8<>"$DH_JOBSERVER"
  read -r -n 1 -u 8 _
  (cd "$dir" && timeout 1800 eqy -f "$here/dv/mutants/m$id.eqy" >eqy.log 2>&1)
  status=$?
  printf '+' >&8
  [ $status -eq 0 ] && grep -q "DONE (PASS" "$dir/eqy.log"
}

run() {
  [ -f "$table" ] || { echo "no mutant table"; return 1; }
  mkdir -p "$build"
  local out=$build/results.txt
  : >"$out"

  # one job limit for every copy, and the objects of the unmutated builds
  jobserver_open "$build"
  mkdir -p "$base/ccache"
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$base/ccache" && pwd)}

  # top-level rows build longest, so they start first. At most MUTANT_COPIES copies
  # are built at once, which bounds the disk that their objects take.
  local copies=${MUTANT_COPIES:-$((${JOBS:-$(nproc)} + 2))}
  while IFS=$'\t' read -r id f n cls old new test; do
    [ "$id" = id ] && continue
    [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]] && continue
    grep -qx "${test#*:}" "$joined" 2>/dev/null || { echo "mutant $id: not joined ($test)" >>"$out"; continue; }
    while [ "$(jobs -rp | wc -l)" -ge "$copies" ]; do wait -n; done
    # a copy's objects take up to a few gigabytes until its verdict
    while [ "$(jobs -rp | wc -l)" -gt 0 ] && [ "$(df -Pk "$build" | awk 'NR == 2 { print $4 }')" -lt 4000000 ]; do
      wait -n
    done
    run_one "$id" "$f" "$n" "$cls" "$old" "$new" "$test" >>"$out" &
  done < <(awk -F'\t' 'NR > 1 { print ($7 ~ /^unit:/) "\t" $0 }' "$table" | sort -s -k1,1n | cut -f2-)
  wait

  # A build that failed beside the other copies can have run out of memory or
  # disk, so it is built once more alone before it counts
  local again
  again=$(sed -n 's/^mutant \([0-9]*\) .*: does not build$/\1/p' "$out")
  for id in $again; do
    sed -i "/^mutant $id (.*: does not build\$/d" "$out"
    IFS=$'\t' read -r _ f n cls old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    run_one "$id" "$f" "$n" "$cls" "$old" "$new" "$test" >>"$out"
    if grep -q "^mutant $id (.*: does not build\$" "$out"; then
      echo "mutant $id: last lines of its build logs"
      sed 's/^/  /' "$build/m$id/build_tail.txt" 2>/dev/null
    fi
  done
  sort -t' ' -k2n "$out"
  local killed survived other
  killed=$(grep -c "killed by" "$out")
  survived=$(grep -c "SURVIVED" "$out")
  other=$(grep -c -e "does not build" -e ": gone" -e "undecided" -e "not joined" "$out")
  echo "mutants: $killed killed, $survived survived, $(grep -c waived "$out") waived, $(grep -c "equivalent by eqy" "$out") equivalent, $(grep -c "listed as known" "$out") known survivors, $other not built, gone, undecided or not joined"
  [ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
}

case ${1:-} in
  draw) draw "${2:-30}" "${3:-}" ;;
  run) run ;;
  *) echo "usage: $0 draw [n] [unit] | run"; exit 2 ;;
esac
