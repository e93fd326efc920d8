#!/bin/sh
# Top-level testbench: build it, run one test of dv/tests/top_tests.txt, or run them all.
#   run_top.sh build | run <test> | all
# TOP_BUILD (build folder), TOP_SEEDS (seeds per test), TOP_ARGS (plusargs added to every
# run) and JOBS come from the environment.
set -u
cd "$(dirname "$0")/../.."
TOP_BUILD="${TOP_BUILD:-${BUILD:-build}/top}"
TOP_SEEDS="${TOP_SEEDS:-1}"
TOP_TIMEOUT="${TOP_TIMEOUT:-900}"
TOP_ARGS="${TOP_ARGS:-}"
JOBS="${JOBS:-2}"
RTL_F="${RTL_F:-rtl/lth_ifu.f}"
SVA_F="${SVA_F:-rtl/lth_ifu_sva.f}"
TB_F=dv/tb/lth_tb.f
LIST=dv/tests/top_tests.txt
KNOWN=dv/tests/known_failures.txt
SIM="$TOP_BUILD/obj/lth_tb_top"

# Every source of the build, file lists included
sources() {
  for list in "$RTL_F" "$SVA_F" "$TB_F"; do
    echo "$list"
    grep -v '^//' "$list"
  done
}

# Backdoor paths that the documents give; a test that needs a missing one fails
tb_defines() {
  grep -qs "u_ftq.backdoor_flip\|u_ftq\.backdoor_flip" doc/*.rst && echo "+define+LTH_TB_FTQ_BACKDOOR"
  grep -qs "u_arrays.g_way\[w\].u_tag_ram" doc/*.rst && echo "+define+LTH_TB_IC_BACKDOOR"
  grep -qs "u_uop_queue.g_bank" doc/*.rst && echo "+define+LTH_TB_UQ_BACKDOOR"
  grep -qs "u_uop_cache" doc/uop_cache.rst && echo "+define+LTH_TB_UC_BACKDOOR"
  return 0
}

build() {
  command -v verilator >/dev/null || { echo "top: verilator not found"; exit 1; }
  # The design, its bound checkers, the reference model and the block
  # checker are all fixed parts of the build, so a missing file fails it
  for file in $(sources); do
    [ -f "$file" ] || { echo "top: $file not found"; exit 1; }
  done
  if [ -x "$SIM" ]; then
    stale=0
    for file in $(sources) doc/*.rst; do
      [ "$file" -nt "$SIM" ] && stale=1
    done
    [ "$stale" -eq 0 ] && { echo "top: $SIM is up to date"; return 0; }
  fi
  mkdir -p "$TOP_BUILD"
  # RTL warnings belong to make lint, so they do not stop the testbench build
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique --top-module lth_tb_top \
    --build-jobs "$JOBS" -Mdir "$TOP_BUILD/obj" -o lth_tb_top $(tb_defines) \
    -f "$RTL_F" -f "$SVA_F" -f "$TB_F" >"$TOP_BUILD/build.log" 2>&1; then
    echo "top: build failed (log $TOP_BUILD/build.log)"
    grep -m 20 '%Error' "$TOP_BUILD/build.log"
    exit 1
  fi
  echo "top: built $SIM"
}

# Runs one program of a test for one seed; prints its PASS or FAIL lines
run_program() {
  test="$1"
  program="$2"
  seed="$3"
  log="$4"
  shift 4
  # shellcheck disable=SC2086
  timeout "$TOP_TIMEOUT" "$SIM" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$test" +prog="$program" +seed="$seed" "$@" $TOP_ARGS >"$log" 2>&1
  code=$?
  grep '^MEASURE' "$log"
  if [ "$code" -eq 0 ] && grep -qx "PASS $test" "$log"; then
    return 0
  fi
  if grep -q "^FAIL $test" "$log"; then
    echo "$(grep -m 1 "^FAIL $test" "$log") ($program, seed $seed, log $log)"
  else
    echo "FAIL $test: exit code $code without a result line ($program, seed $seed, log $log)"
  fi
  grep -m 5 '^ERROR' "$log"
  return 1
}

# Runs one test for every seed and every program it names (a comma list);
# prints its PASS or FAIL lines
run_test() {
  test="$1"
  line=$(awk -v name="$test" '$1 == name' "$LIST")
  [ -n "$line" ] || { echo "top: no test $test in $LIST"; return 1; }
  [ -x "$SIM" ] || { echo "top: $SIM not built"; return 1; }
  # shellcheck disable=SC2086
  set -- $line
  programs=$(echo "$2" | tr ',' ' ')
  shift 2
  mkdir -p "$TOP_BUILD/logs"
  result=0
  for seed in $TOP_SEEDS; do
    seed_ok=1
    for program in $programs; do
      if [ "$programs" = "$program" ]; then
        log="$TOP_BUILD/logs/$test.s$seed.log"
      else
        log="$TOP_BUILD/logs/$test.$program.s$seed.log"
      fi
      run_program "$test" "$program" "$seed" "$log" "$@" || seed_ok=0
    done
    if [ "$seed_ok" -eq 1 ]; then
      echo "PASS $test seed $seed"
    else
      result=1
    fi
  done
  return $result
}

case "${1:-}" in
  build)
    build
    ;;
  run)
    [ $# -eq 2 ] || { echo "usage: $0 run <test>"; exit 2; }
    run_test "$2"
    ;;
  all)
    passed=0
    failed=0
    status=0
    tests=$(awk '!/^#/ && NF { print $1 }' "$LIST")
    [ -n "$tests" ] || { echo "top: no test listed in $LIST"; exit 1; }
    for test in $tests; do
      if run_test "$test"; then
        passed=$((passed + 1))
      else
        failed=$((failed + 1))
        if grep -Eq "^top $test(:|\$)" "$KNOWN" 2>/dev/null; then
          echo "top $test: known issue, listed in $KNOWN"
        else
          status=1
        fi
      fi
    done
    echo "top: $passed passed, $failed failed"
    exit $status
    ;;
  *)
    echo "usage: $0 build | run <test> | all"
    exit 2
    ;;
esac
