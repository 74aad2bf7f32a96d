#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run.sh : generate, build and run the rumur protocol models
# -----------------------------------------------------------------------------
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${MODEL_BUILD:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-3}
mkdir -p "$build"

if ! command -v rumur > /dev/null; then
  echo "FAIL rumur not found (apt-get install rumur)"
  exit 1
fi

failures=0

# Generate and compile one model file; extra arguments go to rumur
build_model() {
  local name=$1
  local source=$2
  local count=$3
  shift 3

  if ! rumur --quiet --threads "$count" --output "$build/$name.c" "$source" "$@"; then
    echo "FAIL $name: rumur rejected the model"
    failures=$((failures + 1))
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "FAIL $name: verifier did not compile"
    failures=$((failures + 1))
    return 1
  fi
}

# Check one model file; extra arguments go to rumur
run_model() {
  local name=$1
  local source=$2
  shift 2
  local log=$build/$name.log

  build_model "$name" "$source" "$threads" "$@" || return

  local start=$SECONDS
  timeout "$limit" "$build/$name" > "$log" 2>&1
  local status=$?
  local elapsed=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: over the ${limit} s limit (see $log)"
    failures=$((failures + 1))
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "FAIL $name: ${states:-no summary} (see $log)"
    failures=$((failures + 1))
  elif [ -z "$states" ] || [ "${states%% *}" -eq 0 ]; then
    # an empty model explores nothing, so it shows nothing
    echo "FAIL $name: ${states:-no state count} (see $log)"
    failures=$((failures + 1))
  else
    echo "PASS $name: $states, ${elapsed} s"
  fi
}

# Check a model that must fail with the error named, on one thread so that
# the trace is a shortest one; extra arguments go to rumur
run_counter() {
  local name=$1
  local source=$2
  local expected=$3
  shift 3
  local log=$build/$name.log

  build_model "$name" "$source" 1 "$@" || return

  local start=$SECONDS
  timeout "$limit" "$build/$name" > "$log" 2>&1
  local status=$?
  local elapsed=$((SECONDS - start))
  local states
  local events
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  events=$(grep -Ec '^Rule .* fired\.$' "$log")

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: over the ${limit} s limit (see $log)"
    failures=$((failures + 1))
  elif grep -q 'No error found' "$log" ||
       ! grep -Eq "^[[:space:]]*(Assertion failed: .*: )?${expected}\$" "$log"; then
    echo "FAIL $name: expected \"$expected\", ${states:-no summary} (see $log)"
    failures=$((failures + 1))
  else
    echo "PASS $name: $expected after $events events, $states, ${elapsed} s"
  fi
}

# Copy of a model with its constants replaced
resize() {
  local source=$1
  local target=$2
  shift 2
  sed "$@" "$source" > "$target"
}

# Variant of a model with its constants replaced and liveness removed
variant() {
  local source=$1
  local target=$2
  shift 2
  sed -e '/^liveness/,/;$/d' "$@" "$source" > "$target"
}

# Message model: one line, exhaustive, with liveness
run_model msg_line "$root/dv/model/dh_msg.m"

# Message model: two lines in one way, bounded depth
variant "$root/dv/model/dh_msg.m" "$build/dh_msg_set.m" \
  -e 's/^  NumAddr *: 1;/  NumAddr     : 2;/' \
  -e 's/^  OutsideMiss *: true;/  OutsideMiss : false;/'
run_model msg_set "$build/dh_msg_set.m" --bound 19

# Bank pipeline model: merges and a snoop, exhaustive with liveness
run_model pipe "$root/dv/model/dh_pipe.m" --deadlock-detection off

# Two entries per port and one credit, so a replay meets a head waiting for it
resize "$root/dv/model/dh_pipe.m" "$build/dh_pipe_stage.m" \
  -e 's/^  NumEntries *: 1;/  NumEntries  : 2;/' \
  -e 's/^  SnoopBudget *: 1;/  SnoopBudget : 0;/' \
  -e 's/^  CreditCap *: 2;/  CreditCap   : 1;/'
run_model pipe_stage "$build/dh_pipe_stage.m" --deadlock-detection off

# GO-I and GO-Err answers, with merges and then with a snoop
resize "$root/dv/model/dh_pipe.m" "$build/dh_pipe_fail.m" \
  -e 's/^  SnoopBudget *: 1;/  SnoopBudget : 0;/' \
  -e 's/^  FailBudget *: 0;/  FailBudget  : 1;/'
run_model pipe_fail "$build/dh_pipe_fail.m" --deadlock-detection off

resize "$root/dv/model/dh_pipe.m" "$build/dh_pipe_fail_snoop.m" \
  -e 's/^  Port0Budget *: 2;/  Port0Budget : 1;/' \
  -e 's/^  FailBudget *: 0;/  FailBudget  : 1;/'
run_model pipe_fail_snoop "$build/dh_pipe_fail_snoop.m" --deadlock-detection off

# Read fills against return slots: one way, port 0's youngest read in another
# set. Each run drops the covers of the paths that its form does not have.
fill=$root/dv/model/dh_fill.m
held_paths=(
  -e '/^cover "read gone back for want of a slot/,/;$/d'
  -e '/^cover "snoop parked on a held tracker/,/;$/d'
  -e '/^cover "kept line of a woken read/,/;$/d'
)
shared_paths=(
  -e '/^cover "oldest read performed as RdCurr/,/;$/d'
  -e '/^cover "RdCurr past its line kept/,/;$/d'
  -e '/^cover "write parked on a kept line/,/;$/d'
  -e '/^cover "read served from another read/,/;$/d'
)

resize "$fill" "$build/dh_fill.m" "${shared_paths[@]}"
run_model fill "$build/dh_fill.m" --deadlock-detection stuck

resize "$build/dh_fill.m" "$build/dh_fill_three.m" \
  -e 's/^  Port1Reads *: 2;/  Port1Reads  : 3;/'
run_model fill_three "$build/dh_fill_three.m" --deadlock-detection stuck

resize "$build/dh_fill.m" "$build/dh_fill_ways.m" \
  -e 's/^  NumWays *: 1;/  NumWays     : 2;/'
run_model fill_ways "$build/dh_fill_ways.m" --deadlock-detection stuck

# Every read in the set: no read can lack a slot at its wake, so that cover goes
resize "$build/dh_fill.m" "$build/dh_fill_set.m" \
  -e 's/^  FarRead *: true;/  FarRead     : false;/' \
  -e '/^cover "read gone back for want of a slot/,/;$/d'
run_model fill_set "$build/dh_fill_set.m" --deadlock-detection stuck

# Line kept for a read freed at F2, and line freed at F2
resize "$fill" "$build/dh_fill_kept.m" \
  -e 's/^  Form *: FormHeld;/  Form        : FormKept;/'
run_counter fill_kept "$build/dh_fill_kept.m" deadlock --deadlock-detection stuck

resize "$fill" "$build/dh_fill_free.m" \
  -e 's/^  Form *: FormHeld;/  Form        : FormFree;/'
run_counter fill_free "$build/dh_fill_free.m" "kept line taken before its read is served" \
  --deadlock-detection stuck

# Line kept and served to hits, with three reads on one line; the write has a
# line of its own except in the write run
resize "$fill" "$build/dh_shared.m" "${held_paths[@]}" \
  -e 's/^  Form *: FormHeld;/  Form        : FormShared;/' \
  -e 's/^  SharedLine *: false;/  SharedLine  : true;/'

shared_run() {
  local name=$1
  shift
  resize "$build/dh_shared.m" "$build/dh_$name.m" "$@"
  run_model "$name" "$build/dh_$name.m" --deadlock-detection stuck
}
apart_write=(-e '/^cover "write parked on a kept line/,/;$/d')
four_reads=(
  -e 's/^  MaxReads *: 3;/  MaxReads    : 4;/'
  -e 's/^  Port0Reads *: 3;/  Port0Reads  : 4;/'
)
two_ways=(-e 's/^  NumWays *: 1;/  NumWays     : 2;/')

shared_run fill_shared "${apart_write[@]}"
shared_run fill_shared_three "${apart_write[@]}" -e 's/^  Port1Reads *: 2;/  Port1Reads  : 3;/'
shared_run fill_shared_ways "${apart_write[@]}" "${two_ways[@]}"
shared_run fill_shared_set "${apart_write[@]}" -e 's/^  FarRead *: true;/  FarRead     : false;/'
shared_run fill_shared_four "${apart_write[@]}" "${four_reads[@]}"
shared_run fill_shared_four_set "${apart_write[@]}" "${four_reads[@]}" \
  -e 's/^  FarRead *: true;/  FarRead     : false;/'
shared_run fill_shared_snoops "${apart_write[@]}" "${two_ways[@]}" \
  -e 's/^  SnoopBudget *: 1;/  SnoopBudget : 2;/'
shared_run fill_shared_slots "${apart_write[@]}" "${two_ways[@]}" \
  -e 's/^  NumSlots *: 2;/  NumSlots    : 3;/'
shared_run fill_shared_write "${two_ways[@]}" -e 's/^  WriteLine *: 2 \* MaxReads;/  WriteLine   : 0;/'

# Every request on a line of its own, as in the other forms: no request meets
# another's line, so those covers go
shared_run fill_shared_apart "${apart_write[@]}" \
  -e 's/^  SharedLine *: true;/  SharedLine  : false;/' \
  -e '/^cover "RdCurr past its line kept/,/;$/d' \
  -e '/^cover "read served from another read/,/;$/d'

# Oldest read that parks on its line kept in I, and a read parked on the set
# that is not woken when it becomes the oldest
resize "$build/dh_shared.m" "$build/dh_fill_shared_park.m" \
  -e 's/^  CurrInvalid *: true;/  CurrInvalid : false;/'
run_counter fill_shared_park "$build/dh_fill_shared_park.m" deadlock --deadlock-detection stuck

resize "$build/dh_shared.m" "$build/dh_fill_shared_wake.m" "${four_reads[@]}" \
  -e 's/^  WakeOldest *: true;/  WakeOldest  : false;/'
run_counter fill_shared_wake "$build/dh_fill_shared_wake.m" deadlock --deadlock-detection stuck

if [ "$failures" -ne 0 ]; then
  echo "model: $failures failure(s)"
  exit 1
fi
echo "model: all passed"
