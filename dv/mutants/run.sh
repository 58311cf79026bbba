#!/usr/bin/env bash
# applies each mutant of the given units to a copy of the tree and runs its test there
# usage: run.sh [UNIT...]   (no unit: every row); one line per mutant, then a summary
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waived=$root/dv/mutants/waived.txt
work=$root/build/mutants
jobs_max=${JOBS:-2}
mkdir -p "$work"

run_mutant() {
  local id=$1 unit=$2 file=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | tar -C "$copy" -xf -

  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$old" "$new"; then
    echo "$id $unit NOLINE" > "$copy/result"
    return
  fi

  # unit:NAME runs dv/unit/NAME, top:NAME:SEED one top-level test
  local command
  case $test in
    unit:*)
      local name=${test#unit:}
      command="tools/sim.sh dv/unit/$name/tb_$name.f tb_$name 1"
      ;;
    top:*)
      local rest=${test#top:}
      local name=${rest%%:*} seed=${rest##*:}
      printf '%s\n' "-f rtl/bn_noc.f" "-f rtl/checkers.f" "-f dv/tb/tb.f" > "$copy/top.f"
      command="tools/sim.sh top.f tb_top $seed +TEST=$name +SEED=$seed"
      ;;
  esac

  (cd "$copy" && timeout 900 bash -c "$command") > "$copy/run.log" 2>&1
  local status=$?
  local verdict
  if grep -q -E 'TEST .* PASSED|^[0-9]+ passed, 0 failed' "$copy/run.log" && [ $status -eq 0 ]; then
    verdict="SURVIVED $test"
  elif [ $status -eq 124 ]; then
    verdict="TIMEOUT $test (not a kill)"
  elif grep -q -E 'TEST .* FAILED|[0-9]+ passed, [1-9][0-9]* failed|[Aa]ssert|watchdog|\$fatal|error: .*(at time|failed)' "$copy/run.log"; then
    verdict="KILLED by $test"
  else
    verdict="NOBUILD"
  fi
  echo "$id $unit $verdict" > "$copy/result"
}

ids=()
while IFS=$'\t' read -r id unit file kind old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$unit"; then continue; fi
  while (($(jobs -rp | wc -l) >= jobs_max)); do wait -n; done
  run_mutant "$id" "$unit" "$file" "$old" "$new" "$test" &
  ids+=("$id")
done < "$table"
wait

killed=0 survived=0 broken=0
for id in "${ids[@]}"; do
  line=$(cat "$work/$id/result")
  echo "$line"
  case $line in
    *KILLED*) killed=$((killed + 1)) ;;
    *SURVIVED* | *TIMEOUT*)
      if [ -f "$waived" ] && grep -q "^$id[[:space:]]" "$waived"; then
        echo "  waived: $(grep "^$id[[:space:]]" "$waived" | cut -f2-)"
      else
        survived=$((survived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $broken not built"
[ "$survived" -eq 0 ]
