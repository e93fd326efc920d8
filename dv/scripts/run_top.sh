#!/bin/sh
# Top-level testbench: build it, run one test of dv/tests/top_tests.txt, or run them all.
#   run_top.sh build | run <test> | all | coverage
# TOP_BUILD (build folder), TOP_SEEDS (seeds per test), TOP_ARGS (plusargs added to every
# run), TOP_COVERAGE (1 to build with line coverage and keep each run's data), JOBS
# (builds and tests side by side), TOP_LIST (test list) and TOP_KNOWN (listed failures)
# come from the environment.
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
LIST="${TOP_LIST:-dv/tests/top_tests.txt}"
KNOWN="${TOP_KNOWN:-dv/tests/known_failures.txt}"
TOP_COVERAGE="${TOP_COVERAGE:-0}"
COVERAGE_TARGET=90
SIM="$TOP_BUILD/obj/lth_tb_top"
SELF="$(pwd)/dv/scripts/run_top.sh"
export TOP_BUILD TOP_SEEDS TOP_TIMEOUT TOP_ARGS TOP_COVERAGE JOBS RTL_F SVA_F
export TOP_LIST="$LIST" TOP_KNOWN="$KNOWN"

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

# Lines of the known-failures list that are neither a top-level entry
# (top TEST PROGRAM /ERE/ REASON) nor a unit or coverage entry (unit NAME
# /ERE/ REASON, coverage: REASON)
known_malformed() {
  [ -f "$KNOWN" ] || return 0
  awk '!/^#/ && NF && !/^top [^ ]+ [^ ]+ \/[^\/]+\/ [^ ]/ && !/^unit [^ ]+ \/[^\/]+\/ [^ ]/ &&
    !/^coverage: [^ ]/ {
    print FILENAME ":" NR ": " $0
  }' "$KNOWN"
}

# Patterns listed for one program of one test, one a line
known_patterns() {
  [ -f "$KNOWN" ] || return 0
  awk -v test="$1" -v program="$2" '$1 == "top" && $2 == test && $3 == program {
    start = index($0, "/")
    rest = substr($0, start + 1)
    print substr(rest, 1, index(rest, "/") - 1)
  }' "$KNOWN"
}

# A failed run is excused only when the list names its program, it ran the
# whole trace to its normal end, and every ERROR line matches a listed pattern.
# A crash, timeout, assertion or stop at the error limit is never excused. The
# testbench's own $fatal leaves a %Error line for its $stop.
known_run() {
  test="$1"
  program="$2"
  log="$3"
  [ -n "$(known_malformed)" ] && return 1
  grep -Eq "^FAIL $test: [0-9]+ errors\$" "$log" || return 1
  grep -qx 'STATS end of run: trace done' "$log" || return 1
  grep '%Error' "$log" | grep -qv 'Verilog \$stop' && return 1
  grep -q '^ERROR ' "$log" || return 1
  known_patterns "$test" "$program" >"$log.known"
  [ -s "$log.known" ] || { rm -f "$log.known"; return 1; }
  unmatched=$(grep '^ERROR ' "$log" | grep -Ev -f "$log.known")
  rm -f "$log.known"
  [ -z "$unmatched" ]
}

# Runs one program of a test for one seed; prints its PASS, KNOWN or FAIL
# lines and returns 0, 2 (a listed failure) or 1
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
  if known_run "$test" "$program" "$log"; then
    echo "KNOWN $test: failure listed in $KNOWN ($program, seed $seed, log $log)"
    grep -m 5 '^ERROR' "$log"
    return 2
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
# prints its PASS, KNOWN or FAIL lines and returns 0, 2 (listed failures
# only) or 1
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
    seed_result=0
    for program in $programs; do
      if [ "$programs" = "$program" ]; then
        log="$TOP_BUILD/logs/$test.s$seed.log"
      else
        log="$TOP_BUILD/logs/$test.$program.s$seed.log"
      fi
      run_program "$test" "$program" "$seed" "$log" "$@"
      code=$?
      [ "$code" -eq 2 ] && [ "$seed_result" -eq 0 ] && seed_result=2
      [ "$code" -eq 1 ] && seed_result=1
    done
    case "$seed_result" in
      0) echo "PASS $test seed $seed" ;;
      2) echo "KNOWN $test seed $seed: listed failures only" ;;
    esac
    [ "$seed_result" -eq 2 ] && [ "$result" -eq 0 ] && result=2
    [ "$seed_result" -eq 1 ] && result=1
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
    malformed=$(known_malformed)
    if [ -n "$malformed" ]; then
      echo "top: lines of $KNOWN not in the format its first line gives:"
      echo "$malformed"
      exit 1
    fi
    # Tests run side by side, JOBS at a time, and report in list order
    results="$TOP_BUILD/results"
    rm -rf "$results"
    mkdir -p "$results"
    echo "$tests" | xargs -P "$JOBS" -I {} sh -c \
      '"$1" run "$2" >"$3/$2.out" 2>&1; echo $? >"$3/$2.rc"' sh "$SELF" {} "$results"
    passed=0
    known=0
    failed=0
    for test in $tests; do
      cat "$results/$test.out"
      case "$(cat "$results/$test.rc" 2>/dev/null)" in
        0) passed=$((passed + 1)) ;;
        2)
          known=$((known + 1))
          echo "top $test: only failures listed in $KNOWN"
          ;;
        *) failed=$((failed + 1)) ;;
      esac
    done
    echo "top: $passed passed, $known failed as listed, $failed failed"
    [ "$failed" -eq 0 ] || exit 1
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
