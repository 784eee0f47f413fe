#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each listed mutant to a copy and run its test
# ============================================================================
set -u
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.txt
out=${BUILD:-build}/mutants
units="$*"
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}
mkdir -p "$out"

if [ ! -f "$table" ]; then
  echo "mutants: table $table missing"
  exit 1
fi

# Build one target in a copy, with the copy as the cache base directory
build_copy() {
  local dir=$1 jobs=$2
  shift 2
  (cd "$dir" && make -s BUILD=build JOBS="$jobs" CCACHE_DIR="$CCACHE_DIR" CCACHE_BASEDIR="$(pwd)" \
    "$@" >build.log 2>&1)
}
export -f build_copy

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 out=$7
  local dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir/"
  if ! python3 dv/mutants/apply.py "$dir/$file" "$line" "$old" "$new"; then
    echo "GONE" >"$dir/result"
    return
  fi
  local target=build/tb/Vtb bin=./tb/Vtb name seed pass_line
  if [ "${test%%:*}" = unit ]; then
    name=${test#unit:}
    name=${name%%:*}
    target=build/unit/$name/Vsim
    bin=./unit/$name/Vsim
    pass_line="^PASS $name"
  else
    name=${test%%:*}
    pass_line="^TEST $name PASSED"
  fi
  seed=${test##*:}
  local began=$SECONDS
  if ! build_copy "$dir" "$copy_jobs" "$target"; then
    echo "NOBUILD" >"$dir/result"
    return
  fi
  local built=$SECONDS
  local rc=0
  (cd "$dir/build" && timeout 600 "$bin" +TEST="$name" +SEED="$seed" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" >test.log 2>&1) || rc=$?
  echo "$((built - began)) $((SECONDS - built))" >"$dir/seconds"
  # Only a failure the testbench reports is a kill, its cycle watchdog included.
  # A wall-clock time-out or a run that never started is not.
  if grep -q "$pass_line" "$dir/build/test.log"; then
    echo "SURVIVED" >"$dir/result"
  elif [ $rc = 124 ]; then
    echo "TIMEOUT" >"$dir/result"
  elif grep -q -E "^TEST $name FAILED|^FAIL $name|%Error|Assertion failed" "$dir/build/test.log"; then
    echo "KILLED" >"$dir/result"
  else
    echo "NORESULT" >"$dir/result"
  fi
}
export -f run_mutant

grep -v '^#' "$table" | while IFS=$'\t' read -r id unit file line kind op old new test; do
  case " $units " in *" $unit "*) ;; *) continue ;; esac
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
done >"$out/selected.tsv"

if [ ! -s "$out/selected.tsv" ]; then
  echo "mutants: no mutant selected for units: $units"
  exit 1
fi

# Two compile jobs per copy, so half as many copies as cores
copy_jobs=${JOBS:-2}
jobs=${MUTANT_JOBS:-$(( $(nproc) / copy_jobs ))}
[ "$jobs" -ge 1 ] || jobs=1
export copy_jobs
start=$(date +%s)

# Unmutated copy first, on every slot: it must build, and it fills the cache
targets=$(cut -f6 "$out/selected.tsv" | sort -u | while read -r test; do
  if [ "${test%%:*}" = unit ]; then
    name=${test#unit:}
    echo "build/unit/${name%%:*}/Vsim"
  else
    echo build/tb/Vtb
  fi
done | sort -u)
rm -rf "$out/base"
mkdir -p "$out/base"
cp -r rtl dv Makefile "$out/base/"
if ! build_copy "$out/base" $((jobs * copy_jobs)) $targets; then
  echo "mutants: the unmutated copy does not build, see $out/base/build.log"
  exit 1
fi
echo "mutants: unmutated copy built in $(( $(date +%s) - start )) s"

# Every named test must pass on the unmutated copy, or its kills mean nothing
base_test() {
  local test=$1 dir=$2 bin=./tb/Vtb name pass_line
  if [ "${test%%:*}" = unit ]; then
    name=${test#unit:}
    name=${name%%:*}
    bin=./unit/$name/Vsim
    pass_line="^PASS $name"
  else
    name=${test%%:*}
    pass_line="^TEST $name PASSED"
  fi
  local seed=${test##*:}
  local log="base_${name}_$seed.log"
  (cd "$dir/build" && timeout 600 "$bin" +TEST="$name" +SEED="$seed" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" >"$log" 2>&1)
  grep -q "$pass_line" "$dir/build/$log" || echo "mutants: $test fails on the unmutated copy, see $dir/build/$log"
}
export -f base_test
cut -f6 "$out/selected.tsv" | sort -u | xargs -P "$jobs" -I{} bash -c 'base_test "$@"' _ {} "$out/base" \
  >"$out/base/failing.txt" &
base_pid=$!

while IFS=$'\t' read -r id file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$out"
done <"$out/selected.tsv" | xargs -0 -n 7 -P "$jobs" bash -c 'run_mutant "$@"' _

wait "$base_pid"

# Result table
killed=0
survived=0
printf '%-4s %-10s %-28s %-9s %7s %7s\n' id unit test result build_s test_s >"$out/results.txt"
while IFS=$'\t' read -r id file line old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo MISSING)
  if [ "$result" = SURVIVED ] && [ -f "$waived" ] && grep -q "^$id " "$waived"; then
    result=WAIVED
  fi
  unit=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
  read -r build_s test_s <"$out/$id/seconds" 2>/dev/null || { build_s=-; test_s=-; }
  printf '%-4s %-10s %-28s %-9s %7s %7s\n' "$id" "$unit" "$test" "$result" "$build_s" "$test_s" >>"$out/results.txt"
  case $result in
    KILLED | WAIVED) killed=$((killed + 1)) ;;
    *) survived=$((survived + 1)) ;;
  esac
done <"$out/selected.tsv"
cat "$out/results.txt"
echo "mutants: $killed killed or waived, $survived not killed, $(( $(date +%s) - start )) s wall time"
if [ -s "$out/base/failing.txt" ]; then
  cat "$out/base/failing.txt"
  exit 1
fi
[ $survived = 0 ]
