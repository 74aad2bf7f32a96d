#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# format.sh : check or apply the Verible layout of source files
# -----------------------------------------------------------------------------
# check|fix file... [--class-body file...]
set -u
mode=${1:-}
if [ "$mode" != check ] && [ "$mode" != fix ]; then
  echo "usage: $0 check|fix file... [--class-body file...]"
  exit 1
fi
shift
flags=$(dirname "$0")/../verible-format.flags
if ! command -v verible-verilog-format >/dev/null; then
  echo "missing tool: verible-verilog-format"
  exit 1
fi
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# A file that does not parse fails here, because the formatter would
# otherwise hand it back unchanged and exit 0.
format() {  # in out
  verible-verilog-format --flagfile="$flags" --failsafe_success=false "$1" \
    >"$2" 2>"$work/err" && ! grep -q "syntax error" "$work/err"
}

# A class-body fragment is formatted inside a class of its own, and its
# banner stays at the first column where the file begins.
format_body() {  # in out
  local banner
  banner=$(awk '!/^\/\//{n = NR - 1; found = 1; exit} END{print found ? n : NR}' "$1")
  head -n "$banner" "$1" >"$work/banner"
  { echo "class format_body;"; tail -n +"$((banner + 1))" "$1"; echo "endclass"; } >"$work/body.sv"
  if ! format "$work/body.sv" "$work/body.out"; then
    # line numbers of the file itself
    W=$work/body.sv F=$1 B=$banner perl -pi \
      -e 's/\Q$ENV{W}\E(:(\d+))?/$ENV{F} . ($2 ? ":" . ($2 + $ENV{B} - 1) : "")/ge' "$work/err"
    return 1
  fi
  if [ "$(head -n 1 "$work/body.out")" != "class format_body;" ] ||
     [ "$(tail -n 1 "$work/body.out")" != "endclass" ]; then
    echo "the class around the fragment did not come back intact" >"$work/err"
    return 1
  fi
  { cat "$work/banner"; sed '1d;$d' "$work/body.out"; } >"$2"
}

status=0
body=0
count=0
for file in "$@"; do
  if [ "$file" = --class-body ]; then
    body=1
    continue
  fi
  count=$((count + 1))
  if [ $body -eq 1 ]; then
    format_body "$file" "$work/out"
  else
    format "$file" "$work/out"
  fi
  if [ $? -ne 0 ]; then
    echo "$file: Verible cannot format it"
    cat "$work/err"
    status=1
  elif ! cmp -s "$file" "$work/out"; then
    if [ "$mode" = fix ]; then
      cp "$work/out" "$file"
      echo "$file: formatted"
    else
      echo "$file: needs formatting"
      diff -u "$file" "$work/out" | head -n 20
      status=1
    fi
  fi
done
echo "format $mode: $count files"
exit $status
