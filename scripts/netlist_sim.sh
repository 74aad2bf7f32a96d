#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# netlist_sim.sh : whole-design netlist in Icarus and Verilator
# -----------------------------------------------------------------------------
set -u
cd "$(dirname "$0")/.."
netlist=${NETLIST:-}
params=${DH_SYNTH_PARAMS:-}
# shellcheck source=run_tests.sh
source scripts/run_tests.sh
out=$build/netlist
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
macros=(dv/unit/ram/asap7/fakeram7_256x256.sv dv/unit/ram/asap7/fakeram_256x64.sv
        dv/unit/ram/asap7/fakeregfile_64x64.sv dv/unit/ram/asap7/fakeregfile_128x64.sv)
mkdir -p "$out"

# =============================================================================
# Inputs
# =============================================================================
missing() { echo "netlist_sim: $1"; rm -rf "$work"; exit 1; }

[ -s "$netlist" ] || missing "no netlist at '$netlist', run make synth SYNTH_UNITS=dh_top first"
[ -d "$cells" ] || missing "no ASAP7 cell models under '$cells'"
command -v iverilog >/dev/null || missing "missing tool: iverilog"
mapfile -t cell_models < <(ls "$cells"/*RVT*.v "$cells"/empty.v)

# The netlist's top is renamed, so the shell in dv/gate can stand in for dh_top
# with its parameters and typed ports.
sed 's/^module dh_top(/module dh_top_netlist(/' "$netlist" >"$out/netlist.v"
grep -q '^module dh_top_netlist(' "$out/netlist.v" || missing "no module dh_top in $netlist"

# Time and peak memory of one command, appended to its log
measured() {  # log step command...
  local log=$1 step=$2
  shift 2
  /usr/bin/time -f "netlist_sim: $step took %e s, peak %M KiB" -a -o "$log" "$@" >>"$log" 2>&1
}

# A run passes on exit status 0 and its pass line
verdict() {  # label status log seconds
  if [ "$2" -eq 0 ] && grep -q "TEST PASSED" "$3"; then
    record "$1" pass "$3" "$4"
  elif [ "$2" -eq 124 ]; then
    record "$1" fail "$3, wall-clock time-out" "$4"
  else
    record "$1" fail "$3" "$4"
  fi
}

# =============================================================================
# Icarus from X
# =============================================================================
gate_sim() {
  local dir=$out/icarus label=netlist:icarus_reset_read iparams=() p status start
  mkdir -p "$dir"
  rm -f "$dir"/*.log
  for p in $params; do iparams+=("-Ptb_gate.${p#-G}"); done
  echo "+timescale+1ns/1ps" >"$dir/timescale.f"
  slot_take
  measured "$dir/build.log" iverilog iverilog -g2012 -o "$dir/sim.vvp" -s tb_gate "${iparams[@]}" \
    -f "$dir/timescale.f" rtl/dh_pkg.sv dv/gate/dh_top.sv dv/gate/tb_gate.sv "${macros[@]}" \
    "$out/netlist.v" "${cell_models[@]}"
  status=$?
  slot_give
  tail -n 1 "$dir/build.log"
  if [ $status -ne 0 ]; then
    record "$label" fail "$dir/build.log"
    return
  fi
  slot_take
  start=$SECONDS
  measured "$dir/run.log" vvp timeout 3600 vvp -n "$dir/sim.vvp"
  status=$?
  slot_give
  tail -n 1 "$dir/run.log"
  verdict "$label" $status "$dir/run.log" $((SECONDS - start))
}

# =============================================================================
# Class-based testbench in Verilator
# =============================================================================
# on the netlist flattened into its cells' liberty functions (syn/netlist_flat.tcl)
tb_sim() {
  local dir=$out/verilator test=smoke_rdshared seed=1 status start label
  label=netlist:$test/$seed
  mkdir -p "$dir"
  rm -f "$dir"/*.log
  slot_take
  DH_NETLIST=$netlist DH_FLAT_NETLIST=$out/netlist_flat.v TMPDIR=/tmp \
    measured "$dir/build.log" yosys yosys -q -l "$dir/yosys.log" -c syn/netlist_flat.tcl
  status=$?
  if [ $status -eq 0 ]; then
    # shellcheck disable=SC2086
    measured "$dir/build.log" verilator verilator "${vflags[@]}" --top-module tb_top $params \
      dv/gate/netlist.vlt rtl/dh_pkg.sv dv/gate/dh_top.sv "${macros[@]}" "$out/netlist_flat.v" \
      -f dv/tb/files.f -Mdir "$dir" -o sim &&
      measured "$dir/build.log" "C++ compile" make -C "$dir" -f Vtb_top.mk "${objcache[@]}"
    status=$?
  fi
  slot_give
  grep "^netlist_sim:" "$dir/build.log"
  if [ $status -ne 0 ]; then
    record "$label" fail "$dir/build.log"
    return
  fi
  slot_take
  start=$SECONDS
  measured "$dir/run.log" simulation timeout 3600 "$dir/sim" "+TEST=$test" "+SEED=$seed" \
    +verilator+rand+reset+2
  status=$?
  slot_give
  tail -n 1 "$dir/run.log"
  verdict "$label" $status "$dir/run.log" $((SECONDS - start))
}

# One after the other, because each build of the whole netlist takes 8 to 13 GB
gate_sim
tb_sim

passed=$(grep -lx pass "$results"/* 2>/dev/null | wc -l)
failed=$(grep -lx fail "$results"/* 2>/dev/null | wc -l)
rm -rf "$work"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -eq 2 ]
