#!/usr/bin/env bash
# =============================================================================
# ils_tb_run.sh : Runs top-level tests and prints one line each
# =============================================================================
# usage: ils_tb_run.sh BUILD_DIR JOBS TIMEOUT test:seed ...
# The kernel and stream tests also need TB_PYTHON, TB_KERNEL_CASES and
# TB_KERNEL_CHECK, and TB_TARGET labels their figures. TB_STOP=1 starts no
# further test once one has failed other than by running out of time.
set -u

build_dir=$1
jobs=$2
timeout_s=$3
shift 3
binary="$build_dir/Vils_tb_top"
log_dir="$build_dir/logs"
mkdir -p "$log_dir"
python_cmd=${TB_PYTHON:-python3}
kernel_cases=${TB_KERNEL_CASES:-}
kernel_check=${TB_KERNEL_CHECK:-}
target=${TB_TARGET:-$(basename "$build_dir")}
kernel_tests=" kernel stream "

run_one() {
  local entry=$1 test seed log status outputs check_log check_status tally
  local extra=()
  test=${entry%%:*}
  seed=${entry##*:}
  if [ -f "$stop_file" ]; then
    echo "SKIP $test seed $seed: not run after an earlier failure" > "$log_dir/$test.$seed.result"
    return
  fi
  log="$log_dir/$test.$seed.log"
  outputs="$log_dir/$test.$seed.outputs.txt"
  check_log="$log_dir/$test.$seed.check.log"
  if [[ $kernel_tests == *" $test "* ]]; then
    rm -f "$outputs" "$check_log"
    extra=(+KERNEL_CASES="$kernel_cases" +KERNEL_OUT="$outputs" +KERNEL_TARGET="$target")
  fi
  timeout "$timeout_s" "$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 ${extra[@]+"${extra[@]}"} > "$log" 2>&1
  status=$?
  line=$(grep -E "^(PASS|FAIL) $test seed $seed\b" "$log" | tail -1)
  # A crash, an assertion stop or a lost line is a failure.
  if [ -z "$line" ]; then
    line="FAIL $test seed $seed: no result line (exit $status), see $log"
  elif [ $status -ne 0 ] && [[ $line == PASS* ]]; then
    line="FAIL $test seed $seed: exit $status after PASS, see $log"
  elif [ "$(grep -c '^%Error' "$log")" -ne 0 ] && [[ $line == PASS* ]]; then
    line="FAIL $test seed $seed: simulator error, see $log"
  fi

  # The kernel outputs go through the accuracy check, and a missing or short
  # file fails there.
  if [[ $kernel_tests == *" $test "* ]]; then
    if [ -z "$kernel_cases" ] || [ -z "$kernel_check" ]; then
      echo "FAIL no case file or accuracy check given" > "$check_log"
      check_status=1
    else
      # shellcheck disable=SC2086
      timeout "$timeout_s" $python_cmd "$kernel_check" --cases "$kernel_cases" \
        --outputs "$outputs" > "$check_log" 2>&1
      check_status=$?
    fi
    tally=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$check_log" | tail -1)
    if [ -z "$tally" ] || [ $check_status -ne 0 ] || [[ $tally != *" 0 failed" ]]; then
      line="FAIL $test seed $seed: accuracy check ${tally:-gave no result} (exit $check_status), see $check_log; simulation: $line"
    fi
  fi
  echo "$line" > "$log_dir/$test.$seed.result"

  # A test stopped by timeout(1) is no failure of a check, so it stops nothing.
  if [ "$stop_on_fail" = 1 ] && [[ $line == FAIL* ]] && [ $status -ne 124 ]; then
    touch "$stop_file"
  fi
}
export -f run_one
export binary log_dir timeout_s python_cmd kernel_cases kernel_check target kernel_tests
export stop_on_fail=${TB_STOP:-0} stop_file="$log_dir/stop"

rm -f "$log_dir"/*.result "$stop_file"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

passed=0
failed=0
skipped=0
for entry in "$@"; do
  test=${entry%%:*}
  seed=${entry##*:}
  result="$log_dir/$test.$seed.result"
  if [ -f "$result" ]; then line=$(cat "$result"); else line="FAIL $test seed $seed: not run"; fi
  echo "$line"
  if [[ $line == PASS* ]]; then
    passed=$((passed + 1))
  elif [[ $line == SKIP* ]]; then
    skipped=$((skipped + 1))
  else
    failed=$((failed + 1))
  fi
done

# kernel figures and accuracy
for entry in "$@"; do
  test=${entry%%:*}
  seed=${entry##*:}
  [[ $kernel_tests == *" $test "* ]] || continue
  label=$(echo "$test" | tr '[:lower:]' '[:upper:]')
  grep -h "^$label " "$log_dir/$test.$seed.log" 2>/dev/null
  grep -h '^worst' "$log_dir/$test.$seed.check.log" 2>/dev/null | sed "s/^/$label $target: /"
done
[ "$skipped" -eq 0 ] || echo "$skipped not run after a failure"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$skipped" -eq 0 ]
