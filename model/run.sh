#!/usr/bin/env bash
# ============================================================================
# run.sh : build and check the Murphi models
# ============================================================================

set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="$root/build/model"
mkdir -p "$out"

# Rumur comes from the Debian package of the same name
command -v rumur > /dev/null || { echo "model: rumur not installed"; exit 1; }

# One cut of mem.m: name, WITH_REFS, WITH_ERRORS, HALT_LATCH
run_cut() {
  local name="$1" refs="$2" errors="$3" latch="$4"
  sed -e "s/^  WITH_REFS   : .*;/  WITH_REFS   : $refs;/" \
      -e "s/^  WITH_ERRORS : .*;/  WITH_ERRORS : $errors;/" \
      -e "s/^  HALT_LATCH  : .*;/  HALT_LATCH  : $latch;/" \
      "$root/model/mem.m" > "$out/$name.m"
  rumur --deadlock-detection stuck "$out/$name.m" -o "$out/$name.c"
  gcc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1 || true
  grep -E "states, .* rules fired" "$out/$name.log" | tail -1 || true
}

status=0

# ============================================================================
# Design cuts: each must end with no error
# ============================================================================

for cut in "mem_order true false true" "mem_errors false true true"; do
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
# Without the halt latch the model must find the stale read
# ============================================================================

run_cut mem_no_latch false true false
if grep -q "read after a dropped write returned data" "$out/mem_no_latch.log"; then
  echo "model: mem_no_latch counterexample found as expected"
else
  echo "model: mem_no_latch FAILED to find the stale read"
  status=1
fi

bash "$root/model/mc_run.sh" "$out" || status=1

exit $status
