#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run top-level tests in parallel and summarize
# ============================================================================
set -u
bin=$1
out=$2
shift 2
mkdir -p "$out"
known_file=dv/tests/known_failures.txt
jobs=$(nproc)

if [ ! -x "$bin" ]; then
  echo "run_tests: testbench binary $bin missing"
  exit 1
fi
if [ $# -eq 0 ]; then
  echo "run_tests: no test listed"
  exit 1
fi

# Each entry is NAME:SEED
run_one() {
  local name=${1%%:*}
  local seed=${1##*:}
  local log="$3/${name}_${seed}.log"
  ( cd "$3" && timeout 900 "$2" +TEST="$name" +SEED="$seed" ) >"$log" 2>&1
  echo $? >"$log.rc"
}
export -f run_one

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$(realpath "$bin")" "$(realpath "$out")"

passed=0
failed=0
known=0
for entry in "$@"; do
  name=${entry%%:*}
  seed=${entry##*:}
  log="$out/${name}_${seed}.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo 99)
  is_known=0
  if [ -f "$known_file" ] && grep -q "^${name}:${seed} " "$known_file"; then
    is_known=1
  fi
  if [ "$rc" = 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    if [ $is_known = 1 ]; then
      echo "XPASS  $name seed $seed (listed as a known failure: take it off the list)"
      failed=$((failed + 1))
    else
      echo "PASS   $name seed $seed"
      passed=$((passed + 1))
    fi
    grep "^FIGURE" "$log" | sed 's/^/       /'
  else
    reason=$(grep -m1 -E "^TEST $name FAILED|%Error|%Fatal|Assertion failed" "$log" | cut -c1-200)
    [ -n "$reason" ] || reason="no result line (exit code $rc)"
    if [ $is_known = 1 ]; then
      echo "KNOWN  $name seed $seed: $reason"
      known=$((known + 1))
    else
      echo "FAIL   $name seed $seed: $reason"
      failed=$((failed + 1))
    fi
  fi
done

echo "known failures (listed in the known-issues list): $known"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
