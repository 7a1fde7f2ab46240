#!/usr/bin/env bash
# ============================================================================
# mc_run.sh : design and fault cuts of the reference cache model
# ============================================================================

set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/model}"
mkdir -p "$out"

# One cut of mc_cache.m: name, CTX_IN_TAG, WAIT_FILLS, INV_PENDING, LOCK_INVALID
run_cut() {
  local name="$1"
  sed -e "s/^  CTX_IN_TAG   : .*;/  CTX_IN_TAG   : $2;/" \
      -e "s/^  WAIT_FILLS   : .*;/  WAIT_FILLS   : $3;/" \
      -e "s/^  INV_PENDING  : .*;/  INV_PENDING  : $4;/" \
      -e "s/^  LOCK_INVALID : .*;/  LOCK_INVALID : $5;/" \
      "$root/model/mc_cache.m" > "$out/$name.m"
  rumur --deadlock-detection stuck "$out/$name.m" -o "$out/$name.c"
  gcc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  grep -E "states, .* rules fired" "$out/$name.log" | tail -1
}

status=0

# ============================================================================
# Design cut
# ============================================================================

run_cut mc_design true true true true
if grep -q "No error found" "$out/mc_design.log"; then
  echo "model: mc_design passed"
else
  echo "model: mc_design FAILED, see $out/mc_design.log"
  status=1
fi

# Either ordering rule of the invalidation suffices on its own
for cut in "mc_fill_wait_only true true false true" "mc_inv_pending_only true false true true"; do
  set -- $cut
  run_cut "$@"
  if grep -q "No error found" "$out/$1.log"; then
    echo "model: $1 passed"
  else
    echo "model: $1 FAILED, see $out/$1.log"
    status=1
  fi
done

# ============================================================================
# Fault cuts: each must find its counterexample
# ============================================================================

check_fault() {
  local name="$1" text="$2"
  if grep -q "$text" "$out/$name.log"; then
    echo "model: $name counterexample found as expected"
  else
    echo "model: $name FAILED to find: $text"
    status=1
  fi
}

run_cut mc_no_ctx_tag false true true true
check_fault mc_no_ctx_tag "hit crosses contexts"

# Either ordering rule alone is enough, so only both cleared must fail
run_cut mc_no_fill_wait true false false true
check_fault mc_no_fill_wait "no stale line after invalidation"

run_cut mc_no_lock_invalid true true true false
check_fault mc_no_lock_invalid "lock count matches queued windows"

exit $status
