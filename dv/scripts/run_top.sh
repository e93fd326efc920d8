#!/bin/sh
# Top-level testbench: build it, run one test of dv/tests/top_tests.txt, or run them all.
#   run_top.sh build | run <test> | all | coverage
# TOP_BUILD (build folder), TOP_SEEDS (seeds per test), TOP_ARGS (plusargs added to every
# run), TOP_COVERAGE (1 to build with line coverage and keep each run's data) and JOBS
# (builds and tests side by side) come from the environment.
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
TOP_COVERAGE="${TOP_COVERAGE:-0}"
COVERAGE_TARGET=90
SIM="$TOP_BUILD/obj/lth_tb_top"
SELF="$(pwd)/dv/scripts/run_top.sh"
export TOP_BUILD TOP_SEEDS TOP_TIMEOUT TOP_ARGS TOP_COVERAGE JOBS RTL_F SVA_F

# Every source of the build, file lists included
sources() {
  for list in "$RTL_F" "$SVA_F" "$TB_F"; do
    echo "$list"
    grep -v '^//' "$list"
  done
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
    [ "$(cat "$TOP_BUILD/coverage_flag" 2>/dev/null)" = "$TOP_COVERAGE" ] || stale=1
    for file in $(sources); do
      [ "$file" -nt "$SIM" ] && stale=1
    done
    [ "$stale" -eq 0 ] && { echo "top: $SIM is up to date"; return 0; }
  fi
  mkdir -p "$TOP_BUILD"
  coverage_flags=""
  [ "$TOP_COVERAGE" = 1 ] && coverage_flags="--coverage-line"
  # RTL warnings belong to make lint, so they do not stop the testbench build
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $coverage_flags \
    --x-initial unique --x-assign unique --top-module lth_tb_top \
    --build-jobs "$JOBS" -Mdir "$TOP_BUILD/obj" -o lth_tb_top \
    -f "$RTL_F" -f "$SVA_F" -f "$TB_F" >"$TOP_BUILD/build.log" 2>&1; then
    echo "top: build failed (log $TOP_BUILD/build.log)"
    grep -m 20 '%Error' "$TOP_BUILD/build.log"
    exit 1
  fi
  echo "$TOP_COVERAGE" >"$TOP_BUILD/coverage_flag"
  echo "top: built $SIM"
}

# Runs one program of a test for one seed; prints its PASS or FAIL lines
run_program() {
  test="$1"
  program="$2"
  seed="$3"
  log="$4"
  shift 4
  coverage_file="$TOP_BUILD/coverage/$(basename "$log" .log).dat"
  mkdir -p "$TOP_BUILD/coverage"
  rm -f "$coverage_file"
  # shellcheck disable=SC2086
  timeout "$TOP_TIMEOUT" "$SIM" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$coverage_file" \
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
    tests=$(awk '!/^#/ && NF { print $1 }' "$LIST")
    [ -n "$tests" ] || { echo "top: no test listed in $LIST"; exit 1; }
    [ -x "$SIM" ] || { echo "top: $SIM not built"; exit 1; }
    # Tests run side by side, JOBS at a time, and report in list order
    results="$TOP_BUILD/results"
    rm -rf "$results"
    mkdir -p "$results"
    echo "$tests" | xargs -P "$JOBS" -I {} sh -c \
      '"$1" run "$2" >"$3/$2.out" 2>&1; echo $? >"$3/$2.rc"' sh "$SELF" {} "$results"
    passed=0
    failed=0
    status=0
    for test in $tests; do
      cat "$results/$test.out"
      if [ "$(cat "$results/$test.rc" 2>/dev/null)" = 0 ]; then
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
  coverage)
    # Line coverage of the RTL over every run of the last test-top, merged
    # by verilator_coverage and summed by lcov
    command -v lcov >/dev/null || { echo "coverage: lcov not found"; exit 1; }
    [ "$TOP_COVERAGE" = 1 ] || { echo "coverage: TOP_COVERAGE is not 1"; exit 1; }
    set -- "$TOP_BUILD"/coverage/*.dat
    [ -f "$1" ] || { echo "coverage: no coverage data in $TOP_BUILD/coverage (run test-top first)"; exit 1; }
    verilator_coverage --write-info "$TOP_BUILD/all.info" "$@" >"$TOP_BUILD/coverage.log" 2>&1 ||
      { echo "coverage: verilator_coverage failed (log $TOP_BUILD/coverage.log)"; exit 1; }
    lcov --extract "$TOP_BUILD/all.info" "rtl/*" --exclude "*_checker.sv" --rc branch_coverage=1 \
      -o "$TOP_BUILD/rtl.info" >>"$TOP_BUILD/coverage.log" 2>&1 ||
      { echo "coverage: lcov failed (log $TOP_BUILD/coverage.log)"; exit 1; }
    lcov --summary "$TOP_BUILD/rtl.info" --rc branch_coverage=1 >"$TOP_BUILD/summary.txt" 2>&1
    lines=$(awk '/lines\.*:/ { sub("%", "", $2); print $2 }' "$TOP_BUILD/summary.txt")
    branches=$(awk '/branches\.*:/ { sub("%", "", $2); print $2 }' "$TOP_BUILD/summary.txt")
    if [ -z "$lines" ] || [ -z "$branches" ]; then
      echo "coverage: no line or branch figure in $TOP_BUILD/summary.txt"
      cat "$TOP_BUILD/summary.txt"
      exit 1
    fi
    echo "MEASURE coverage_lines $lines coverage_branches $branches (target $COVERAGE_TARGET, $# runs)"
    if awk -v l="$lines" -v b="$branches" -v want="$COVERAGE_TARGET" 'BEGIN { exit !(l >= want && b >= want) }'; then
      echo "coverage: PASS"
    elif grep -Eq "^coverage(:|\$)" "$KNOWN" 2>/dev/null; then
      echo "coverage: below target, known issue, listed in $KNOWN"
    else
      echo "coverage: FAIL"
      exit 1
    fi
    ;;
  *)
    echo "usage: $0 build | run <test> | all | coverage"
    exit 2
    ;;
esac
