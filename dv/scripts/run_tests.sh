#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run unit and top-level tests in parallel
# ============================================================================
set -u
build=$(realpath -m "$1")
shift
out=$build/tests
mkdir -p "$out"
known_file=dv/tests/known_failures.txt
jobs=${TEST_JOBS:-$(nproc)}

if [ $# -eq 0 ]; then
  echo "run_tests: no test listed"
  exit 1
fi

# Entries are NAME:SEED for top-level tests and unit:BENCH:SEED for unit benches
run_one() {
  local entry=$1 build=$2 out=$3
  local kind=top name seed bin
  if [ "${entry%%:*}" = unit ]; then
    kind=unit
    entry=${entry#unit:}
  fi
  name=${entry%%:*}
  seed=${entry##*:}
  local log="$out/${name}_${seed}.log"
  rm -f "$out/${name}_${seed}.dat"
  if [ $kind = unit ]; then
    bin=$build/unit/$name/Vsim
    ( cd "$out" && timeout 900 "$bin" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"${name}_${seed}.dat" ) >"$log" 2>&1
  else
    bin=$build/tb/Vtb
    ( cd "$out" && timeout 900 "$bin" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"${name}_${seed}.dat" ) >"$log" 2>&1
  fi
  echo $? >"$log.rc"
}
export -f run_one

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$out"

passed=0
failed=0
known=0
for entry in "$@"; do
  pass_line=
  if [ "${entry%%:*}" = unit ]; then
    entry=${entry#unit:}
    name=${entry%%:*}
    pass_line="^PASS $name"
  else
    name=${entry%%:*}
    pass_line="^TEST $name PASSED"
  fi
  seed=${entry##*:}
  log="$out/${name}_${seed}.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo 99)
  is_known=0
  if [ -f "$known_file" ] && grep -q "^${name}:${seed} " "$known_file"; then
    is_known=1
  fi
  if [ "$rc" = 0 ] && grep -q "$pass_line" "$log"; then
    if [ $is_known = 1 ]; then
      echo "XPASS  $name seed $seed (listed as a known failure: take it off the list)"
      failed=$((failed + 1))
    else
      echo "PASS   $name seed $seed"
      passed=$((passed + 1))
    fi
    grep "^FIGURE" "$log" | sed 's/^/       /'
  else
    reason=$(grep -m1 -E "^TEST $name FAILED|^FAIL|%Error|%Fatal|Assertion failed" "$log" | cut -c1-200)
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
