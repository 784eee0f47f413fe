#!/usr/bin/env bash
# ============================================================================
# run_proof.sh : run one SymbiYosys task and print its result line
# ============================================================================
set -u
formal_dir=$1
out=$2
limit=$3
proof=$4

file=${proof%%:*}
task=${proof##*:}
name=${file}_${task}
dir=$out/$name
log=$out/$name.log
result=$out/$name.result

# Run
start=$(date +%s)
rc=0
(cd "$formal_dir" && timeout "$limit" sby -f -d "$dir" "$file.sby" "$task") >"$log" 2>&1 || rc=$?
seconds=$(($(date +%s) - start))

# Status, depth and engine as SymbiYosys recorded them
status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)
engine_seconds=$(cut -d' ' -f3 "$dir/status" 2>/dev/null)
[ $rc -eq 124 ] && status=TIMEOUT
[ -n "$status" ] || status=ERROR
mode=$(sed -n 's/^mode[[:space:]]\+//p' "$dir/config.sby" 2>/dev/null | head -1)
depth=$(sed -n 's/^depth[[:space:]]\+//p' "$dir/config.sby" 2>/dev/null | head -1)
engine=$(sed -n '/^\[engines\]/{n;p}' "$dir/config.sby" 2>/dev/null | head -1)
case $mode in
  prove) kind="induction $depth" ;;
  cover) kind="cover to $depth" ;;
  *) kind="bmc depth $depth" ;;
esac

{
  printf 'formal %-20s %-8s %-18s %-16s %5d s, engine %s s\n' "$name" "$status" "$kind" "${engine:-?}" \
    "$seconds" "${engine_seconds:-?}"
  # Each cover is named by the comment above it in the harness
  if [ "$mode" = cover ]; then
    grep -o 'reached cover statement .* step [0-9]*' "$log" | sed 's/.* at \([^:]*\):\([0-9]*\)\..* step \([0-9]*\)/\1 \2 \3/' \
      | sort -u | sort -k3,3n | while read -r source line step; do
        label=$(head -n "$line" "$formal_dir/$source" | grep '^ *//' | tail -n 1 | sed 's/^ *\/\/ *//')
        printf '    step %2d  %s\n' "$step" "$label"
      done
  fi
  if [ "$status" != PASS ] || [ $rc -ne 0 ]; then
    grep -m3 -E 'failed assertion|unreached cover|ERROR' "$log" | sed 's/^/    /'
  fi
} >"$result"

[ "$status" = PASS ] && [ $rc -eq 0 ]
