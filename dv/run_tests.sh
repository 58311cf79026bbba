#!/usr/bin/env bash
# usage: dv/run_tests.sh OUT_DIR
# SIM is the simulator command: $SIM FILELIST TOP SEED [WORDS...]. JOBS runs tests side by side.
set -uo pipefail

out_dir=$1
jobs_max=${JOBS:-1}
timeout_s=${TEST_TIMEOUT:-600}
unit_seed=${UNIT_SEED:-1}
top_list=dv/tests/top_tests.txt
known_list=dv/tests/known_failures.txt
mkdir -p "$out_dir"

names=()
commands=()
weights=()

# test lists: name seed [plusargs], one file list and top module per list. A run of WEIGHT takes
# that many job slots, for simulations that need more memory than one slot allows.
add_list() {
  local list=$1 prefix=$2 top=$3 dut=$4 weight=$5
  shift 5
  if [[ ! -f "$list" ]]; then
    echo "note: $list is missing, no $top tests"
    return
  fi
  printf '%s\n' "$@" > "$out_dir/$top.f"
  while read -r name seed extra; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    names+=("$prefix$name.$seed")
    commands+=("SIM_DUT=$dut $SIM $out_dir/$top.f $top $seed +TEST=$name +SEED=$seed $extra")
    weights+=("$weight")
  done < "$list"
}

# the heaviest runs start first, so that the others fill the slots around them
add_list dv/home/tests/mesh_tests.txt home_mesh/ tb_home_mesh bn_noc 3 \
  "-f rtl/bn_noc.f" "-f rtl/checkers.f" "-f rtl/home/home_units.f" "-f rtl/home/checkers/checkers.f" \
  "-f dv/ram/ram_models.f" "-f dv/home/mesh/mesh.f"
add_list "$top_list" "" tb_top bn_noc 1 "-f rtl/bn_noc.f" "-f rtl/checkers.f" "-f dv/tb/tb.f"
add_list dv/home/tests/home_tests.txt home/ tb_home bn_home 1 \
  "-f rtl/home/home.f" "-f rtl/home/home_checkers.f" "-f dv/ram/ram_models.f" "-f dv/home/tb/tb.f"

add_list dv/d2d/link/link_tests.txt d2d_link/ tb_d2d_link bn_d2d 1 \
  "-f rtl/router/router.f" "-f rtl/d2d/d2d.f" "-f rtl/d2d/d2d_checkers.f" "-f dv/ram/ram_models.f" \
  "-f dv/d2d/link/link.f"
add_list dv/d2d/tests/d2d_tests.txt d2d/ tb_d2d bn_d2d 1 \
  "-f rtl/d2d/d2d.f" "-f rtl/d2d/d2d_checkers.f" "-f dv/ram/ram_models.f" "-f dv/d2d/tb/tb.f"

# unit testbenches: one file list per top module
for file_list in dv/unit/*/tb_*.f; do
  [[ -e "$file_list" ]] || continue
  top=$(basename "$file_list" .f)
  unit=$(basename "$(dirname "$file_list")")
  dut=""
  if [[ -n "$(find rtl -name "bn_${unit}.v" -print -quit)" ]]; then
    dut=bn_${unit}
  fi
  names+=("unit/${top#tb_}")
  commands+=("SIM_DUT=$dut $SIM $file_list $top $unit_seed")
  weights+=(1)
done

# a known failure is listed by test name, or by name.seed for one seed alone
is_known() {
  [[ -f "$known_list" ]] || return 1
  grep -q -e "^$1[[:space:]]" -e "^${1%.*}[[:space:]]" "$known_list"
}

run_one() {
  local index=$1
  local name=${names[$index]}
  local log="$out_dir/${name//\//_}.log"
  local start=$SECONDS
  local status=PASS

  echo "${commands[$index]}" > "$log"
  if ! timeout "$timeout_s" bash -c "${commands[$index]}" >> "$log" 2>&1; then
    status=FAIL
  fi

  # a testbench that counts its checks must report no failure
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [[ -n "$summary" && ! "$summary" =~ ' 0 failed' ]]; then
    status=FAIL
  fi
  echo "$status $((SECONDS - start))" > "$out_dir/${name//\//_}.result"
}

# slots held by the running jobs
declare -A job_slots
slots_used() {
  local pid total=0
  for pid in "${!job_slots[@]}"; do
    if kill -0 "$pid" 2> /dev/null; then
      total=$((total + job_slots[$pid]))
    else
      unset "job_slots[$pid]"
    fi
  done
  echo "$total"
}

for index in "${!names[@]}"; do
  slots=${weights[$index]}
  ((slots > jobs_max)) && slots=$jobs_max
  while (($(slots_used) + slots > jobs_max)); do
    wait -n
  done
  run_one "$index" &
  job_slots[$!]=$slots
done
wait

passed=0
failed=0
known=0
for index in "${!names[@]}"; do
  name=${names[$index]}
  status=FAIL
  seconds=0
  read -r status seconds < "$out_dir/${name//\//_}.result" 2>/dev/null
  if is_known "$name"; then
    if [[ "$status" == PASS ]]; then
      echo "PASS  $name (${seconds} s, listed as a known failure)"
      passed=$((passed + 1))
    else
      echo "KNOWN $name (${seconds} s)"
      known=$((known + 1))
    fi
  elif [[ "$status" == PASS ]]; then
    echo "PASS  $name (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL  $name (${seconds} s, log $out_dir/${name//\//_}.log)"
    failed=$((failed + 1))
  fi
done

echo "$known known failures"
echo "$passed passed, $failed failed"
((failed == 0))
