#!/usr/bin/env bash
# proves mutants equivalent to the RTL, one eqy job or more per mutant (ID.eqy, ID_SIZE.eqy)
# usage: dv/mutants/eqy/run.sh [ID...]   (no ID: every job); fails unless every proof passes
set -uo pipefail
shopt -s nullglob
root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs_dir=$root/dv/mutants/eqy
table=$root/dv/mutants/mutants.tsv
work=$root/build/mutants/eqy
mkdir -p "$work"

if [ $# -eq 0 ]; then
  set -- $(for job in "$jobs_dir"/*.eqy; do basename "$job" | sed 's/[_.].*//'; done | sort -u)
fi

failed=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  job_files=("$jobs_dir/$id.eqy" "$jobs_dir/${id}"_*.eqy)
  job_files=($(for job in "${job_files[@]}"; do [ -f "$job" ] && echo "$job"; done))
  if [ -z "$row" ] || [ ${#job_files[@]} -eq 0 ]; then
    echo "$id: no table row or no job"
    failed=1
    continue
  fi
  file=$(cut -f3 <<<"$row")
  old=$(cut -f5 <<<"$row")
  new=$(cut -f6 <<<"$row")

  for job in "${job_files[@]}"; do
    name=$(basename "$job" .eqy)
    dir=$work/$name
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r "$root/rtl" "$dir/gold"
    cp -r "$root/rtl" "$dir/gate"
    if ! python3 "$root/dv/mutants/apply.py" "$dir/gate/${file#rtl/}" "$old" "$new"; then
      echo "$name: mutated line not found in $file"
      failed=1
      continue
    fi
    cp "$job" "$dir/job.eqy"

    # eqy exits 0 only when every partition is proved; an unknown or timed-out one fails
    (cd "$dir" && timeout 600 eqy -f job.eqy) > "$dir/eqy.log" 2>&1
    status=$?
    if [ $status -eq 0 ] && [ -f "$dir/job/PASS" ]; then
      echo "$name PROVED"
    else
      echo "$name NOT PROVED (exit $status, log $dir/eqy.log)"
      failed=1
    fi
  done
done

exit $failed
