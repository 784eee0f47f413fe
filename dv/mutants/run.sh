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
  if ! (cd "$dir" && make -s BUILD=build JOBS=2 CCACHE_DIR="$CCACHE_DIR" CCACHE_BASEDIR="$(pwd)" "$target" >build.log 2>&1); then
    echo "NOBUILD" >"$dir/result"
    return
  fi
  local rc=0
  (cd "$dir/build" && timeout 600 "$bin" +TEST="$name" +SEED="$seed" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" >test.log 2>&1) || rc=$?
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
jobs=$(( $(nproc) / 2 ))
[ "$jobs" -ge 1 ] || jobs=1
start=$(date +%s)
while IFS=$'\t' read -r id file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$out"
done <"$out/selected.tsv" | xargs -0 -n 7 -P "$jobs" bash -c 'run_mutant "$@"' _

# Result table
killed=0
survived=0
printf '%-4s %-10s %-28s %s\n' id unit test result >"$out/results.txt"
while IFS=$'\t' read -r id file line old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo MISSING)
  if [ "$result" = SURVIVED ] && [ -f "$waived" ] && grep -q "^$id " "$waived"; then
    result=WAIVED
  fi
  unit=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
  printf '%-4s %-10s %-28s %s\n' "$id" "$unit" "$test" "$result" >>"$out/results.txt"
  case $result in
    KILLED | WAIVED) killed=$((killed + 1)) ;;
    *) survived=$((survived + 1)) ;;
  esac
done <"$out/selected.tsv"
cat "$out/results.txt"
echo "mutants: $killed killed or waived, $survived not killed, $(( $(date +%s) - start )) s wall time"
[ $survived = 0 ]
