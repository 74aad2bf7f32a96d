# -----------------------------------------------------------------------------
# jobserver.sh : job slots shared by every script
# -----------------------------------------------------------------------------
# Sourced, not run. Every build and simulation holds one slot, and the slots are
# the tokens of a GNU make jobserver, so the C++ compiles of all builds share
# the same limit. A caller hands its fifo down in DH_JOBSERVER.

# =============================================================================
# Open
# =============================================================================
jobserver_open() {  # dir for a new fifo
  if [ -z "${DH_JOBSERVER:-}" ]; then
    DH_JOBSERVER=$(cd "$1" && pwd)/jobserver
    rm -f "$DH_JOBSERVER"
    mkfifo "$DH_JOBSERVER"
    exec 9<>"$DH_JOBSERVER"
    printf '%*s' "${JOBS:-$(nproc)}" '' | tr ' ' '+' >&9
  else
    exec 9<>"$DH_JOBSERVER"
  fi
  export DH_JOBSERVER
  export MAKEFLAGS="-j --jobserver-auth=fifo:$DH_JOBSERVER"
}

# =============================================================================
# Slots
# =============================================================================
slot_take() { read -r -n 1 -u 9 _; }
slot_give() { printf '+' >&9; }
