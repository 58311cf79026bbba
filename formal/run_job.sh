#!/usr/bin/env bash
# Runs one SymbiYosys task and prints one line: job, result, depth, seconds.
set -u

sby_file=$1
task=$2
out_dir=$3
time_limit=${4:-420}

job=$(basename "$sby_file" .sby)_$task
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
cd "$(dirname "$0")"

# The planner's functions are read as automatic, because the formal front end
# shares the variables of a static function between generate copies.
# Jobs running side by side share the copy, so it is replaced by a rename, never rewritten in place.
mkdir -p "$out_dir/planner"
planner_copy=$(mktemp "$out_dir/planner/.bn_mc_planner.XXXXXX")
sed -E 's/^(\s*)function (\[|integer)/\1function automatic \2/' \
  ../rtl/ni/bn_mc_planner.v >"$planner_copy"
mv -f "$planner_copy" "$out_dir/planner/bn_mc_planner.v"

start=$(date +%s)
timeout "$time_limit" sby -f -d "$out_dir/$job" "$(basename "$sby_file")" "$task" \
  >"$out_dir/$job.log" 2>&1
exit_code=$?
seconds=$(($(date +%s) - start))

status=ERROR
if [ "$exit_code" -eq 124 ]; then
  status=TIMEOUT
elif [ -f "$out_dir/$job/status" ]; then
  status=$(awk 'NR == 1 { print $1 }' "$out_dir/$job/status")
elif grep -q "Keyboard interrupt or external termination" "$out_dir/$job.log"; then
  status=TIMEOUT
fi

# abc reports the failing frame before the trace is written, and the trace
# writer stops on the hierarchical names of the mesh jobs
if [ "$status" = ERROR ] && grep -q "was asserted in frame" "$out_dir/$job.log"; then
  status=FAIL
fi

mode=$(awk '$1 == "mode" { print $2 }' "$out_dir/$job/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" { print $2 }' "$out_dir/$job/config.sby" 2>/dev/null)
case "$mode" in
  prove) bound=unbounded ;;
  cover) bound="cover<=${depth:-20}" ;;
  *) bound="depth ${depth:-20}" ;;
esac

# a reach job must fail, which shows that its goal lies within the bound
expect=$(awk '$1 == "expect" { print toupper($2) }' "$out_dir/$job/config.sby" 2>/dev/null)
expect=${expect:-PASS}
result=$status
[ "$expect" != PASS ] && result="$status/$expect"

printf '%-18s %-10s %-12s %5ds\n' "$job" "$result" "$bound" "$seconds"
[ "$status" = "$expect" ]
