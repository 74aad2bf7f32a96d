#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# mutants.sh : draw and run one-line RTL faults
# -----------------------------------------------------------------------------
# draw [n]  add n rows (default 30) to dv/mutants/table.tsv from lines drawn with shuf
# run       apply each row whose unit has joined to a copy and run its test
set -u
cd "$(dirname "$0")/.."
table=dv/mutants/table.tsv
joined=dv/mutants/joined.txt
build=${BUILD:-build}/mutants

# Fault operators, tried in this order on a drawn line; control first
control_ops=('==/!=' '!=/==' '&&/||' '||/&&' "1'b1/1'b0" "1'b0/1'b1" ' < / <= ' ' > / >= ' '(!/(')
data_ops=(' + / - ' ' - / + ' ' ^ / | ' ' & / | ' ' | / & ' '<</>>' '~/')

units() { ls rtl/dh_*.sv | grep -v -e dh_pkg -e _chk -e dh_top -e dh_ram_ -e dh_rst_sync; }

first_op() {  # line, ops... -> "old/new" of the first operator present
  local line=$1; shift
  local op
  for op in "$@"; do
    if [[ $line == *"${op%%/*}"* ]]; then echo "$op"; return 0; fi
  done
  return 1
}

draw() {
  local want=${1:-30} seed=${SEED:-20261220} half
  half=$((want / 2))
  mkdir -p "$(dirname "$table")"
  [ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
  local next
  next=$(($(tail -n +2 "$table" | wc -l) + 1))
  local cand
  cand=$(mktemp)
  for f in $(units); do
    awk -v f="$f" '{ t=$0; sub(/\/\/.*/, "", t);
      if (t ~ /^[[:space:]]*$/ || t ~ /^[[:space:]]*(module|import|parameter|localparam|input|output|typedef|logic|endmodule)/) next;
      cls = (t ~ /(if \(|case|valid|ready|state|full|empty|_q <= |count|ptr|credit)/) ? "control" : "data";
      printf "%s\t%d\t%s\n", f, NR, cls }' "$f"
  done >"$cand"
  for cls in control data; do
    grep -P "\t$cls\$" "$cand" | shuf --random-source=<(yes "$seed$cls") | while IFS=$'\t' read -r f n c; do
      [ "$half" -le 0 ] && break
      local text op
      text=$(sed -n "${n}p" "$f")
      if [ "$c" = control ]; then op=$(first_op "$text" "${control_ops[@]}") || continue
      else op=$(first_op "$text" "${data_ops[@]}") || continue; fi
      grep -qP "^[0-9]+\t$f\t$n\t" "$table" && continue
      local new=${text/"${op%%/*}"/"${op#*/}"}
      printf '%d\t%s\t%d\t%s\t%s\t%s\t%s\n' "$next" "$f" "$n" "$c" "$text" "$new" "TBD" >>"$table"
      next=$((next + 1))
      half=$((half - 1))
    done
  done
  rm -f "$cand"
}

run() {
  [ -f "$table" ] || { echo "no mutant table"; return 1; }
  local killed=0 survived=0 skipped=0 total=0
  while IFS=$'\t' read -r id f n cls old new test; do
    [ "$id" = id ] && continue
    local unit
    unit=$(basename "$f" .sv)
    grep -qx "$unit" "$joined" 2>/dev/null || { skipped=$((skipped + 1)); continue; }
    total=$((total + 1))
    local dir=$build/m$id
    rm -rf "$dir"; mkdir -p "$dir"
    cp -r rtl dv scripts Makefile "$dir"/
    if [ "$(sed -n "${n}p" "$f")" != "$old" ]; then
      echo "mutant $id: line gone ($f:$n)"; survived=$((survived + 1)); continue
    fi
    python3 - "$dir/$f" "$n" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = open(path).read().split('\n')
text[line - 1] = new
open(path, 'w').write('\n'.join(text))
PY
    local kind=${test%%:*} name=${test#*:}
    if (cd "$dir" && BUILD=build scripts/run_tests.sh "$kind" "$name" >run.log 2>&1); then
      echo "mutant $id ($f:$n): SURVIVED $test"; survived=$((survived + 1))
    elif grep -q "build.log" "$dir/run.log" && ! grep -q "run.log\|\.log)" <(grep -v build.log "$dir/run.log"); then
      echo "mutant $id ($f:$n): does not build"; survived=$((survived + 1))
    else
      echo "mutant $id ($f:$n): killed by $test"; killed=$((killed + 1))
    fi
  done <"$table"
  echo "mutants: $killed killed, $survived not killed, $skipped not yet joined, of $total run"
  [ "$survived" -eq 0 ]
}

case ${1:-} in
  draw) draw "${2:-30}" ;;
  run) run ;;
  *) echo "usage: $0 draw [n] | run"; exit 2 ;;
esac
