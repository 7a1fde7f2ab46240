#!/usr/bin/env bash
# ============================================================================
# mc_run.sh : design and fault cuts of the reference cache model
# ============================================================================

set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/model}"
threads="${MODEL_THREADS:-2}"
mkdir -p "$out"

# One cut of mc_cache.m: its name, then NAME=VALUE for every constant that
# differs from the model file
run_cut() {
  local name="$1" edits=() pair
  shift
  for pair in "$@"; do
    edits+=(-e "s/^  ${pair%%=*} *: .*;/  ${pair%%=*} : ${pair#*=};/")
  done
  sed "${edits[@]}" "$root/model/mc_cache.m" > "$out/$name.m"
  rm -f "$out/$name" "$out/$name.log"
  rumur --threads "$threads" --deadlock-detection stuck "$out/$name.m" -o "$out/$name.c" &&
    gcc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread &&
    { timeout 300 "$out/$name" > "$out/$name.log" 2>&1
      [ $? -eq 124 ] && echo "time-out after 300 s" >> "$out/$name.log"; }
  grep -E "states, .* rules fired" "$out/$name.log" | tail -1
}

status=0

# ============================================================================
# Design cuts: each must end with no error
# ============================================================================

check_pass() {
  if grep -q "No error found" "$out/$1.log"; then
    echo "model: $1 passed"
  else
    echo "model: $1 FAILED, see $out/$1.log"
    status=1
  fi
}

# Drains run only with one line address and one-line windows, because
# otherwise the cut runs past five minutes
run_cut mc_design DRAINS=false
check_pass mc_design
run_cut mc_design_drains NUM_LINE=1 TWO_LINES=false
check_pass mc_design_drains

# ============================================================================
# Fault cuts: each must find its counterexample
# ============================================================================

check_fault() {
  local name="$1" text="$2" found
  found="$(grep -o -E "$text" "$out/$name.log" | head -1)"
  if [ -n "$found" ]; then
    echo "model: $name counterexample found as expected: $found"
  else
    echo "model: $name FAILED to find: $text"
    status=1
  fi
}

run_cut mc_no_ctx_tag CTX_IN_TAG=false
check_fault mc_no_ctx_tag "hit crosses contexts"

run_cut mc_no_entry_block ENTRY_BLOCK=false
check_fault mc_no_entry_block "window reads another [a-z]+|no stale line|hit on a swept line"

run_cut mc_no_lock_invalid LOCK_INVALID=false
check_fault mc_no_lock_invalid "window reads another [a-z]+|fill target held|one fill per way"

run_cut mc_no_seq_hold SEQ_HOLD=false
check_fault mc_no_seq_hold "window reads another [a-z]+|fill target held|one fill per way"

run_cut mc_no_early_hold EARLY_HOLD=false
check_fault mc_no_early_hold "oldest window fits|deadlock"

run_cut mc_no_drain_wait DRAIN_WAIT=false
check_fault mc_no_drain_wait "window reads another [a-z]+|fill target held|one fill per way"

run_cut mc_no_forward FWD_SELECT=false
check_fault mc_no_forward "tag match in two ways|one way per tag|window reads another [a-z]+|hit crosses contexts|fill target held|one fill per way"

run_cut mc_no_read_forward FWD_READ=false
check_fault mc_no_read_forward "tag match in two ways|one way per tag|window reads another [a-z]+|hit crosses contexts|fill target held|one fill per way"

run_cut mc_no_sweep_forward FWD_SWEEP=false DRAINS=false
check_fault mc_no_sweep_forward "window reads another [a-z]+|fill target held|one fill per way|no stale line"

run_cut mc_no_sweep_clean SWEEP_CLEAN=false DRAINS=false
check_fault mc_no_sweep_clean "window reads another [a-z]+|no stale line|hit on a swept line"

exit $status
