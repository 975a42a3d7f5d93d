#!/usr/bin/env bash
# =============================================================================
# ils_mmse_tb_run.sh : Runs MMSE top-level tests and prints one line each
# =============================================================================
# usage: ils_mmse_tb_run.sh BUILD_DIR JOBS TIMEOUT test:seed ...
# The accuracy test also needs MMSE_PYTHON and MMSE_ACCURACY (the check
# script). MMSE_TARGET names the summary line and the log folder. With
# MMSE_COVERAGE_PREFIX set, each run writes its coverage data to
# PREFIX.TEST.SEED.dat, removed first so that a crash leaves no old file.
set -u

build_dir=$1
jobs=$2
timeout_s=$3
shift 3
target=${MMSE_TARGET:-$(basename "$build_dir")}
binary="$build_dir/Vils_mmse_tb_top"
log_dir="$build_dir/logs/$target"
mkdir -p "$log_dir"
python_cmd=${MMSE_PYTHON:-python3}
accuracy_check=${MMSE_ACCURACY:-}
coverage_prefix=${MMSE_COVERAGE_PREFIX:-}

run_one() {
  local entry=$1 test seed log status line dump check_log check_status tally
  local extra=()
  test=${entry%%:*}
  seed=${entry##*:}
  log="$log_dir/$test.$seed.log"
  dump="$log_dir/$test.$seed.dump.txt"
  check_log="$log_dir/$test.$seed.check.log"
  if [ "$test" = accuracy ]; then
    rm -f "$dump" "$check_log"
    extra=(+dump="$dump")
  fi
  if [ -n "$coverage_prefix" ]; then
    rm -f "$coverage_prefix.$test.$seed.dat"
    extra+=(+verilator+coverage+file+"$coverage_prefix.$test.$seed.dat")
  fi
  timeout "$timeout_s" "$binary" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 ${extra[@]+"${extra[@]}"} > "$log" 2>&1
  status=$?
  line=$(grep -E "^(PASS|FAIL) $test seed $seed\b" "$log" | tail -1)

  # A crash, an assertion stop, a time-out or a lost line is a failure.
  if [ -z "$line" ]; then
    line=$(grep -E "^FAIL $test: watchdog" "$log" | tail -1)
    line="FAIL $test seed $seed: ${line:-no result line} (exit $status), see $log"
  elif [ $status -ne 0 ] && [[ $line == PASS* ]]; then
    line="FAIL $test seed $seed: exit $status after PASS, see $log"
  elif grep -q '^%Error' "$log" && [[ $line == PASS* ]]; then
    line="FAIL $test seed $seed: simulator error, see $log"
  fi

  # the dumped sets go through the float64 check, and a missing file fails
  if [ "$test" = accuracy ]; then
    if [ -z "$accuracy_check" ] || [ ! -f "$accuracy_check" ]; then
      echo "FAIL accuracy check script '${accuracy_check}' not found" > "$check_log"
      check_status=1
    else
      # shellcheck disable=SC2086
      timeout "$timeout_s" $python_cmd "$accuracy_check" "$dump" > "$check_log" 2>&1
      check_status=$?
    fi
    tally=$(grep -E '^mmse_accuracy: [0-9]+ sets judged, [0-9]+ above' "$check_log" | tail -1)
    if [ -z "$tally" ] || [ $check_status -ne 0 ] || [[ $tally != *", 0 above"* ]]; then
      line="FAIL $test seed $seed: accuracy check ${tally:-gave no result} (exit $check_status), see $check_log; simulation: $line"
    fi
  fi
  echo "$line" > "$log_dir/$test.$seed.result"
}
export -f run_one
export binary log_dir timeout_s python_cmd accuracy_check coverage_prefix

rm -f "$log_dir"/*.result
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

passed=0
failed=0
for entry in "$@"; do
  test=${entry%%:*}
  seed=${entry##*:}
  result="$log_dir/$test.$seed.result"
  if [ -f "$result" ]; then line=$(cat "$result"); else line="FAIL $test seed $seed: not run"; fi
  echo "$line"
  if [[ $line == PASS* ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done

# figures of the performance runs
for entry in "$@"; do
  test=${entry%%:*}
  seed=${entry##*:}
  grep -h '^PERF ' "$log_dir/$test.$seed.log" 2>/dev/null
  if [ "$test" = accuracy ]; then
    grep -h -E '^(worst|mmse_accuracy|FAIL)' "$log_dir/$test.$seed.check.log" 2>/dev/null | sed 's/^/ACCURACY /'
  fi
done
echo "$target: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
