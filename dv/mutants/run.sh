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

# a test that fails by its own checks or watchdog says so in its log
tb_failed='TEST .* FAILED|[0-9]+ passed, [1-9][0-9]* failed|watchdog|timed out|timeout'

# elaborates the file list of a test, so that a build error is never taken for a kill
builds() {
  local copy=$1 file_list=$2 top=$3
  (cd "$copy" && timeout 300 slang -q --timescale 1ns/1ps --top "$top" -f "$file_list") \
    > "$copy/build.log" 2>&1
}

has_proof() {
  compgen -G "$root/dv/mutants/eqy/$1.eqy" > /dev/null ||
    compgen -G "$root/dv/mutants/eqy/$1_*.eqy" > /dev/null
}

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

  # unit:NAME runs dv/unit/NAME, top:NAME:SEED one top-level test, home:NAME:SEED one home test,
  # d2d:NAME:SEED one adapter test
  local command file_list top
  case $test in
    unit:*)
      local name=${test#unit:}
      file_list=dv/unit/$name/tb_$name.f
      top=tb_$name
      command="tools/sim.sh $file_list $top 1"
      ;;
    top:*)
      local rest=${test#top:}
      local name=${rest%%:*} seed=${rest##*:}
      printf '%s\n' "-f rtl/bn_noc.f" "-f rtl/checkers.f" "-f dv/tb/tb.f" > "$copy/top.f"
      file_list=top.f
      top=tb_top
      command="tools/sim.sh top.f tb_top $seed +TEST=$name +SEED=$seed"
      ;;
    home:*)
      local rest=${test#home:}
      local name=${rest%%:*} seed=${rest##*:}
      printf '%s\n' "-f rtl/home/home.f" "-f rtl/home/home_checkers.f" "-f dv/ram/ram_models.f" \
        "-f dv/home/tb/tb.f" > "$copy/home.f"
      file_list=home.f
      top=tb_home
      command="tools/sim.sh home.f tb_home $seed +TEST=$name +SEED=$seed"
      ;;
    d2d:*)
      local rest=${test#d2d:}
      local name=${rest%%:*} seed=${rest##*:}
      printf '%s\n' "-f rtl/d2d/d2d.f" "-f rtl/d2d/d2d_checkers.f" "-f dv/ram/ram_models.f" \
        "-f dv/d2d/tb/tb.f" > "$copy/d2d.f"
      file_list=d2d.f
      top=tb_d2d
      command="tools/sim.sh d2d.f tb_d2d $seed +TEST=$name +SEED=$seed"
      ;;
    *)
      echo "$id $unit NOTEST $test" > "$copy/result"
      return
      ;;
  esac

  (cd "$copy" && timeout 900 bash -c "$command") 2>&1 |
    awk -f "$root/dv/mutants/trim_log.awk" > "$copy/run.log"
  local status=${PIPESTATUS[0]}
  local verdict
  if [ $status -eq 0 ] && grep -q -E 'TEST .* PASSED|^[0-9]+ passed, 0 failed' "$copy/run.log"; then
    verdict="SURVIVED $test"
  elif [ $status -eq 124 ]; then
    verdict="TIMEOUT $test (not a kill)"
  elif [ $status -ne 0 ] && grep -q -E "$tb_failed" "$copy/run.log"; then
    verdict="KILLED by $test"
  elif ! builds "$copy" "$file_list" "$top"; then
    verdict="NOBUILD"
  elif [ $status -ne 0 ] && grep -q -i -E 'assert|bn_[a-z_]+_chk: ' "$copy/run.log"; then
    verdict="KILLED by $test (assertion)"
  else
    verdict="NOVERDICT $test (exit $status, see run.log)"
  fi

  # a survivor with an equivalence job is settled by the proof
  if [[ $verdict == SURVIVED* || $verdict == TIMEOUT* ]] && has_proof "$id"; then
    if bash "$root/dv/mutants/eqy/run.sh" "$id" > "$copy/eqy.log" 2>&1; then
      verdict="EQUIVALENT (eqy, $test survived)"
    else
      verdict="$verdict, equivalence not proved"
    fi
  fi
  echo "$id $unit $verdict" > "$copy/result"
}

# rows in table order; the top-level runs, which take longest, are started first
ids=()
rows=()
while IFS=$'\t' read -r id unit file kind old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$unit"; then continue; fi
  ids+=("$id")
  rows+=("$id"$'\t'"$unit"$'\t'"$file"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done < "$table"
for pass in top unit; do
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id unit file old new test <<< "$row"
    kind=unit
    [[ $test == top:* || $test == home:* || $test == d2d:* ]] && kind=top
    [[ $kind == "$pass" ]] || continue
    while (($(jobs -rp | wc -l) >= jobs_max)); do wait -n; done
    rm -f "$work/$id/result"
    run_mutant "$id" "$unit" "$file" "$old" "$new" "$test" &
  done
done
wait

killed=0 survived=0 equivalent=0 waived_count=0 broken=0
for id in "${ids[@]}"; do
  line=$(cat "$work/$id/result" 2>/dev/null || echo "$id NORESULT")
  echo "$line"
  case $line in
    *KILLED*) killed=$((killed + 1)) ;;
    *EQUIVALENT*) equivalent=$((equivalent + 1)) ;;
    *NOBUILD* | *NOLINE*) broken=$((broken + 1)) ;;
    *SURVIVED* | *TIMEOUT*)
      if [ -f "$waived" ] && grep -q "^$id[[:space:]]" "$waived"; then
        echo "  waived: $(grep "^$id[[:space:]]" "$waived" | cut -f2-)"
        waived_count=$((waived_count + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    # a test that could not run counts against the table
    *) survived=$((survived + 1)) ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $equivalent proved equivalent," \
  "$waived_count waived, $broken not built"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
