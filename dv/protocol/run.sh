#!/usr/bin/env bash
# Model-check the L1 I-cache fill and invalidation protocol with rumur.
#
#   run.sh            every model must finish with no error
#   run.sh --planted  every model, with the late-miss rule of finding R10
#                     removed, must report stale data delivered to a fetch
#
# Verifiers are built under /tmp/lth_murphi. LTH_MURPHI_TIMEOUT sets the
# limit per model in seconds (300 by default).

set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build=/tmp/lth_murphi
limit="${LTH_MURPHI_TIMEOUT:-300}"
models=(l1i_messages l1i_pipeline)

planted=0
case "${1:-}" in
  "") ;;
  --planted) planted=1 ;;
  *)
    echo "usage: $0 [--planted]" >&2
    exit 2
    ;;
esac

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found (apt-get install -y rumur)" >&2
    exit 1
  fi
done

mkdir -p "$build"
passed=0
failed=0

# check NAME SOURCE EXPECT: EXPECT is "clean" or the error text that must appear
check() {
  local name="$1" source="$2" expect="$3"
  local log="$build/$name.log"
  local start end rc=0

  if ! rumur --threads 2 --output "$build/$name.c" "$source" > "$build/$name.rumur.log" 2>&1; then
    echo "FAIL $name: rumur did not translate the model (see $build/$name.rumur.log)"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "FAIL $name: the verifier did not compile (see $build/$name.cc.log)"
    return 1
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1 || rc=$?
  end=$(date +%s)

  local states
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, \([0-9][0-9]*\) rules fired.*/\1 states, \2 rules/p' "$log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "FAIL $name: did not finish within ${limit} s"
    return 1
  fi
  if [ -z "$states" ]; then
    echo "FAIL $name: no state count in the verifier output (exit $rc, see $log)"
    return 1
  fi

  if [ "$expect" = clean ]; then
    if [ "$rc" -ne 0 ] || ! grep -q "No error found" "$log"; then
      echo "FAIL $name: $states, $((end - start)) s, exit $rc"
      grep -A 2 "error trace for" "$log" | sed -n '3s/^[[:space:]]*/  /p'
      grep -E "liveness property|deadlock|not hit" "$log" | sed 's/^[[:space:]]*/  /' | head -n 4
      echo "  (full trace in $log)"
      return 1
    fi
    echo "PASS $name: $states, $((end - start)) s, no error, no deadlock, liveness proved"
    sed -n 's/^[[:space:]]*cover \(".*"\) hit \([0-9]*\) times$/  cover \1: \2/p' "$log"
  else
    if [ "$rc" -eq 0 ]; then
      echo "FAIL $name: the planted bug was not caught ($states, $((end - start)) s)"
      return 1
    fi
    if ! grep -q "$expect" "$log"; then
      echo "FAIL $name: failed for another reason than \"$expect\" (exit $rc, see $log)"
      return 1
    fi
    echo "PASS $name: planted bug caught, \"$expect\" after $states, $((end - start)) s"
  fi
}

for model in "${models[@]}"; do
  source="$here/$model.m"
  if [ ! -f "$source" ]; then
    echo "FAIL $model: $source is missing"
    failed=$((failed + 1))
    continue
  fi

  if [ "$planted" -eq 1 ]; then
    copy="$build/${model}_planted.m"
    sed 's/^  AttachToMarked: false;/  AttachToMarked: true;/' "$source" > "$copy"
    if ! grep -q '^  AttachToMarked: true;' "$copy"; then
      echo "FAIL ${model}_planted: the late-miss rule could not be removed"
      failed=$((failed + 1))
      continue
    fi
    if check "${model}_planted" "$copy" "stale data delivered to a fetch"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    if check "$model" "$source" clean; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
