#!/usr/bin/env bash
# usage: dv/coverage/run_coverage.sh OUT_DIR
# JOBS builds and runs side by side, TOP_LIST replaces dv/tests/top_tests.txt and COVERAGE_OPT sets
# the C++ optimization of the per-cycle code.
set -uo pipefail

out_dir=$1
jobs_max=${JOBS:-2}
opt_level=${COVERAGE_OPT:--O1}
run_timeout_s=${TEST_TIMEOUT:-900}
build_timeout_s=${BUILD_TIMEOUT:-3600}
unit_seed=${UNIT_SEED:-1}
top_list=${TOP_LIST:-dv/tests/top_tests.txt}
minimum=${COVERAGE_MIN:-90}

mkdir -p "$out_dir/build" "$out_dir/logs" "$out_dir/data"
rm -f "$out_dir"/data/*.dat "$out_dir/runs.txt" "$out_dir/report.txt"
runs_file=$out_dir/runs.txt
touch "$runs_file"

# Every tile has its own NODE_ID, so the mesh is compiled once per node. Modules stay separate
# (-fno-inline) so that the units shared between tiles are compiled once, and only the per-cycle
# code is optimized, because the coverage tables of the constructors are large.
verilator_options=(
  --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --coverage-line --coverage-user --timescale 1ns/1ps
  -fno-inline -j 1 --output-groups 8
  -MAKEFLAGS "OPT_FAST=$opt_level OPT_SLOW=-O0"
)
top_sources=(-f rtl/bn_noc.f -f rtl/checkers.f -f dv/coverage/cover.f -f dv/tb/tb.f)

record() {
  echo "$1 $2 $3" >> "$runs_file"
}

# build NAME TOP SOURCES... into OUT/build/NAME
build() {
  local name=$1 top=$2
  shift 2
  local start=$SECONDS status=PASS
  rm -f "$out_dir/build/$name/$top"
  if ! timeout "$build_timeout_s" verilator "${verilator_options[@]}" --top-module "$top" \
    -Mdir "$out_dir/build/$name" -o "$top" "$@" > "$out_dir/logs/build_$name.log" 2>&1; then
    status=FAIL
  fi
  [[ -x "$out_dir/build/$name/$top" ]] || status=FAIL
  record "build/$name" "$status" $((SECONDS - start))
  [[ "$status" == PASS ]]
}

# run NAME TEST BINARY [PLUSARGS...]: a run passes on exit 0 with no error message and a clean
# summary, and a top-level run must also print that its TEST passed
run() {
  local name=$1 test=$2 binary=$3
  shift 3
  local log=$out_dir/logs/${name//\//_}.log
  local start=$SECONDS status=PASS
  if [[ ! -x "$binary" ]]; then
    echo "no binary $binary" > "$log"
    record "$name" FAIL 0
    return
  fi
  if ! timeout "$run_timeout_s" "$binary" +verilator+error+limit+1000 \
    "+verilator+coverage+file+$out_dir/data/${name//\//_}.dat" "$@" > "$log" 2>&1; then
    status=FAIL
  fi
  if grep -q '%Error' "$log"; then
    status=FAIL
  fi
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [[ -n "$summary" && ! "$summary" =~ ' 0 failed' ]]; then
    status=FAIL
  fi
  if [[ -n "$test" ]] && ! grep -q "^TEST $test PASSED" "$log"; then
    status=FAIL
  fi
  record "$name" "$status" $((SECONDS - start))
}

# top-level runs: the default mesh, or one build per set of parameter overrides
declare -A variant_options=([top]="")
top_names=()
top_tests=()
top_variants=()
top_plusargs=()
if [[ ! -f "$top_list" ]]; then
  echo "error: $top_list is missing" >&2
  record "$top_list" FAIL 0
else
  while read -r name seed extra; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    variant=top
    overrides=""
    plusargs="+TEST=$name +SEED=$seed +verilator+seed+$seed"
    for word in $extra; do
      case "$word" in
        -G*)
          overrides+=" $word"
          variant+="_${word#-G}"
          ;;
        +*) plusargs+=" $word" ;;
        *) echo "note: $name $seed: option $word has no counterpart here and is left out" ;;
      esac
    done
    variant=${variant//[^A-Za-z0-9_]/}
    variant_options[$variant]=$overrides
    top_tests+=("$name")
    top_names+=("top/$name/$seed")
    top_variants+=("$variant")
    top_plusargs+=("$plusargs")
  done < "$top_list"
fi

# wait for a free job slot
slot() {
  while (($(jobs -rp | wc -l) >= jobs_max)); do
    wait -n
  done
}

start=$SECONDS

# builds, the mesh first because it takes longest
variants=()
for variant in "${!variant_options[@]}"; do
  if [[ " ${top_variants[*]} " == *" $variant "* ]]; then
    variants+=("$variant")
  fi
done
for variant in $(printf '%s\n' "${variants[@]}" | sort); do
  slot
  # shellcheck disable=SC2086
  build "$variant" tb_top ${variant_options[$variant]} "${top_sources[@]}" &
done
unit_lists=()
for file_list in dv/unit/*/tb_*.f; do
  [[ -e "$file_list" ]] || continue
  unit_lists+=("$file_list")
  top=$(basename "$file_list" .f)
  slot
  build "unit_$top" "$top" -f "$file_list" -f dv/coverage/cover.f &
done
wait

# unit testbenches, then the top-level tests
for file_list in "${unit_lists[@]}"; do
  top=$(basename "$file_list" .f)
  unit=$(basename "$(dirname "$file_list")")
  slot
  run "unit/$unit/${top#tb_}" "" "$out_dir/build/unit_$top/$top" "+verilator+seed+$unit_seed" &
done
for index in "${!top_names[@]}"; do
  slot
  # shellcheck disable=SC2086
  run "${top_names[$index]}" "${top_tests[$index]}" "$out_dir/build/${top_variants[$index]}/tb_top" \
    ${top_plusargs[$index]} &
done
wait

# merge and report
shopt -s nullglob
data_files=("$out_dir"/data/*.dat)
if ((${#data_files[@]} == 0)); then
  echo "error: no coverage data was written" >&2
  exit 1
fi
verilator_coverage --write "$out_dir/merged.dat" "${data_files[@]}"
verilator_coverage --annotate "$out_dir/annotated" --annotate-min 1 "$out_dir/merged.dat" \
  > "$out_dir/logs/annotate.log" 2>&1
python3 dv/coverage/report.py "$out_dir/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --runs "$runs_file" --minimum "$minimum" > "$out_dir/report.txt"
status=$?

for section in "Runs" "Coverage per file" "Totals" "Uncovered lines and branches" "Exclusions" \
  "Cover points"; do
  if ! grep -qx "$section" "$out_dir/report.txt"; then
    echo "error: the report has no section '$section'" >&2
    status=1
  fi
done

sed -n '/^Totals$/,/^$/p' "$out_dir/report.txt"
grep -E '^[0-9]+ passed, [0-9]+ failed$|cover points reached$' "$out_dir/report.txt"
echo "report in $out_dir/report.txt, $((SECONDS - start)) s"
exit $status
