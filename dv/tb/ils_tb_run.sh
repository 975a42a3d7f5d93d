#!/usr/bin/env bash
# =============================================================================
# ils_tb_run.sh : Runs top-level tests and prints one line each
# =============================================================================
# usage: ils_tb_run.sh BUILD_DIR JOBS TIMEOUT test:seed ...
set -u

build_dir=$1
jobs=$2
timeout_s=$3
shift 3
binary="$build_dir/Vils_tb_top"
log_dir="$build_dir/logs"
mkdir -p "$log_dir"

run_one() {
  local entry=$1 test seed log status
  test=${entry%%:*}
  seed=${entry##*:}
  log="$log_dir/$test.$seed.log"
  timeout "$timeout_s" "$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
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
  echo "$line" > "$log_dir/$test.$seed.result"
}
export -f run_one
export binary log_dir timeout_s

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
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
