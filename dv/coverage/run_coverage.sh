#!/usr/bin/env bash
# usage: dv/coverage/run_coverage.sh OUT_DIR
# JOBS sets the compile and run parallelism, TOP_LIST replaces dv/tests/top_tests.txt, HOME_LIST
# replaces dv/coverage/home_tests.txt, D2D_LIST replaces dv/d2d/tests/d2d_tests.txt and
# COVERAGE_OPT sets the C++ optimization of the per-cycle code.
set -uo pipefail

out_dir=$1
jobs_max=${JOBS:-2}
opt_level=${COVERAGE_OPT:--O1}
run_timeout_s=${TEST_TIMEOUT:-900}
build_timeout_s=${BUILD_TIMEOUT:-3600}
unit_seed=${UNIT_SEED:-1}
top_list=${TOP_LIST:-dv/tests/top_tests.txt}
home_list=${HOME_LIST:-dv/coverage/home_tests.txt}
d2d_list=${D2D_LIST:-dv/d2d/tests/d2d_tests.txt}
minimum=${COVERAGE_MIN:-90}

mkdir -p "$out_dir/build" "$out_dir/logs" "$out_dir/data"
rm -rf "$out_dir"/data/*.dat "$out_dir/runs.txt" "$out_dir"/report*.txt "$out_dir/annotated"
runs_file=$out_dir/runs.txt
touch "$runs_file"

# Every tile has its own NODE_ID, so the mesh is compiled once per node. Modules stay separate
# (-fno-inline) so that the units shared between tiles are compiled once, and only the per-cycle
# code is optimized, because the coverage tables of the constructors are large.
verilator_options=(
  --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --coverage-line --coverage-user --timescale 1ns/1ps
  -fno-inline --output-groups 8
  -MAKEFLAGS "OPT_FAST=$opt_level OPT_SLOW=-O0 -f $PWD/dv/coverage/testbench_opt.mk"
  dv/coverage/coverage.vlt
)
top_sources=(-f rtl/bn_noc.f -f rtl/checkers.f -f dv/coverage/cover.f -f dv/tb/tb.f)

# The home testbench keeps its tasks out of line (no_inline_task), which Verilator refuses (IMPURE)
# for tasks that touch module variables, because it does not schedule those accesses. The waiver is
# safe because the tasks run only in initial processes that wait on clock edges.
home_sources=(
  -Wno-IMPURE -f rtl/home/home.f -f rtl/home/home_checkers.f -f dv/ram/ram_models.f
  -f dv/coverage/cover.f -f dv/home/tb/tb.f
)

d2d_sources=(
  -Wno-IMPURE -f rtl/d2d/d2d.f -f rtl/d2d/d2d_checkers.f -f dv/ram/ram_models.f
  -f dv/coverage/cover.f -f dv/d2d/tb/tb.f
)

record() {
  echo "$1 $2 $3" >> "$runs_file"
}

# build NAME TOP THREADS SOURCES... into OUT/build/NAME
build() {
  local name=$1 top=$2 threads=$3
  shift 3
  local start=$SECONDS status=PASS
  rm -f "$out_dir/build/$name/$top"
  if ! timeout "$build_timeout_s" verilator "${verilator_options[@]}" -j "$threads" \
    --top-module "$top" -Mdir "$out_dir/build/$name" -o "$top" "$@" \
    > "$out_dir/logs/build_$name.log" 2>&1; then
    status=FAIL
  fi
  [[ -x "$out_dir/build/$name/$top" ]] || status=FAIL
  # the precompiled headers, objects and archives take about 200 MB a build and are not needed
  # once the binary is linked
  find "$out_dir/build/$name" -maxdepth 1 -type f \( -name '*.gch' -o -name '*.o' -o -name '*.a' \) \
    -delete
  record "build/$name" "$status" $((SECONDS - start))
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

# home runs, one build
home_names=()
home_tests=()
home_plusargs=()
if [[ ! -f "$home_list" ]]; then
  echo "error: $home_list is missing" >&2
  record "$home_list" FAIL 0
else
  while read -r name seed extra; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    home_tests+=("$name")
    home_names+=("home/$name/$seed")
    home_plusargs+=("+TEST=$name +SEED=$seed +verilator+seed+$seed $extra")
  done < "$home_list"
fi

# adapter runs, one build
d2d_names=()
d2d_tests=()
d2d_plusargs=()
if [[ ! -f "$d2d_list" ]]; then
  echo "error: $d2d_list is missing" >&2
  record "$d2d_list" FAIL 0
else
  while read -r name seed extra; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    d2d_tests+=("$name")
    d2d_names+=("d2d/$name/$seed")
    d2d_plusargs+=("+TEST=$name +SEED=$seed +verilator+seed+$seed $extra")
  done < "$d2d_list"
fi

# wait for a free job slot
slot() {
  while (($(jobs -rp | wc -l) >= jobs_max)); do
    wait -n
  done
}

start=$SECONDS

# Each mesh build takes a slot of its own, compiling on every slot's share of the cores, beside the
# unit testbenches, which are each built and run in a slot. The top-level runs fill the slots once
# their mesh is built.
variants=()
for variant in "${!variant_options[@]}"; do
  if [[ " ${top_variants[*]} " == *" $variant "* ]]; then
    variants+=("$variant")
  fi
done
mesh_builds=()
home_build=()
d2d_build=()
if ((${#d2d_names[@]} > 0)); then
  slot
  build d2d tb_d2d "$jobs_max" "${d2d_sources[@]}" &
  d2d_build=($!)
fi
if ((${#home_names[@]} > 0)); then
  slot
  build home tb_home "$jobs_max" "${home_sources[@]}" &
  home_build=($!)
fi
for variant in $(printf '%s\n' "${variants[@]}" | sort); do
  slot
  # shellcheck disable=SC2086
  build "$variant" tb_top "$jobs_max" ${variant_options[$variant]} "${top_sources[@]}" &
  mesh_builds+=($!)
done
for file_list in dv/unit/*/tb_*.f; do
  [[ -e "$file_list" ]] || continue
  top=$(basename "$file_list" .f)
  unit=$(basename "$(dirname "$file_list")")
  slot
  {
    build "unit_$top" "$top" 1 -f "$file_list" -f dv/coverage/cover.f
    run "unit/$unit/${top#tb_}" "" "$out_dir/build/unit_$top/$top" "+verilator+seed+$unit_seed"
  } &
done
# a build that slot() has already reaped needs no wait
((${#mesh_builds[@]} > 0)) && wait "${mesh_builds[@]}" 2> /dev/null
for index in "${!top_names[@]}"; do
  slot
  # shellcheck disable=SC2086
  run "${top_names[$index]}" "${top_tests[$index]}" "$out_dir/build/${top_variants[$index]}/tb_top" \
    ${top_plusargs[$index]} &
done
((${#d2d_build[@]} > 0)) && wait "${d2d_build[@]}" 2> /dev/null
for index in "${!d2d_names[@]}"; do
  slot
  # shellcheck disable=SC2086
  run "${d2d_names[$index]}" "${d2d_tests[$index]}" "$out_dir/build/d2d/tb_d2d" \
    ${d2d_plusargs[$index]} &
done
((${#home_build[@]} > 0)) && wait "${home_build[@]}" 2> /dev/null
for index in "${!home_names[@]}"; do
  slot
  # shellcheck disable=SC2086
  run "${home_names[$index]}" "${home_tests[$index]}" "$out_dir/build/home/tb_home" \
    ${home_plusargs[$index]} &
done
wait

status=0
failed=$(grep -c -v ' PASS ' "$runs_file")
if ((failed > 0)); then
  grep -v ' PASS ' "$runs_file" | sed 's/^/failed: /' >&2
  status=1
fi
echo "runs: $(grep -c ' PASS ' "$runs_file") passed, $failed failed"

# merge and report
shopt -s nullglob
data_files=("$out_dir"/data/*.dat)
if ((${#data_files[@]} == 0)); then
  echo "error: no coverage data was written" >&2
  exit 1
fi
merged=$out_dir/merged.dat
verilator_coverage --write "$merged" "${data_files[@]}" || status=1
verilator_coverage --report summary,hier "$merged" > "$out_dir/report.txt" 2>&1 || status=1
verilator_coverage --annotate "$out_dir/annotated" --annotate-all --annotate-min 1 "$merged" \
  > "$out_dir/logs/annotate.log" 2>&1 || status=1

# The home node and the adapter are reported apart from the NoC: their points are those whose
# source is under rtl/home or rtl/d2d or is their cover module, picked by their file key.
home_key=$'\x01f\x02[^\x01]*(rtl/home/|dv/coverage/bn_home_cov\\.sv)'
d2d_key=$'\x01f\x02[^\x01]*(rtl/d2d/|dv/coverage/bn_d2d_cov\\.sv)'
for part in home d2d; do
  key_name=${part}_key
  {
    head -1 "$merged"
    grep -a -E -e "${!key_name}" "$merged"
  } > "$out_dir/$part.dat"
done
grep -a -v -E -e "$home_key" -e "$d2d_key" "$merged" > "$out_dir/noc.dat"
for part in noc home d2d; do
  verilator_coverage --report summary "$out_dir/$part.dat" > "$out_dir/report_$part.txt" 2>&1 ||
    status=1
done

# line and branch totals, where coverage.vlt and the RTL's own pragmas set the scope
for part in noc home d2d; do
  for kind in line branch; do
    percent=$(sed -n -E "s/^ +$kind +: +([0-9.]+)% .*/\1/p" "$out_dir/report_$part.txt" | head -1)
    if [[ -z "$percent" ]]; then
      echo "error: no $part $kind total in $out_dir/report_$part.txt" >&2
      status=1
    elif ! awk -v value="$percent" -v minimum="$minimum" 'BEGIN { exit !(value >= minimum) }'; then
      echo "error: $part $kind coverage $percent% is below $minimum%" >&2
      status=1
    fi
  done
done

# cover points of the plan: an annotated line starting with % has no reached point, one without
# a count was never built
{
  echo
  echo "Cover points"
  for source in dv/coverage/*_cov.sv rtl/checkers/*.sv rtl/home/checkers/*.sv \
    rtl/d2d/checkers/*.sv; do
    annotated=$out_dir/annotated/$(basename "$source")
    grep -q 'cover property' "$source" || continue
    if [[ ! -f "$annotated" ]]; then
      echo "missing   $source"
      continue
    fi
    awk -v file="$source" '
      { text = substr($0, 9) }
      match(text, /^ *[A-Za-z_][A-Za-z0-9_]* *:/) {
        label = substr(text, RSTART, RLENGTH - 1)
        gsub(/ /, "", label)
      }
      text ~ /(^|[^A-Za-z0-9_])cover property/ {
        state = "reached"
        if ($0 ~ /^%/) state = "unreached"
        else if ($0 !~ /^[ ~][0-9]+ /) state = "missing"
        printf "%-9s %s:%d %s\n", state, file, FNR, label
        label = ""
      }' "$annotated"
  done
} > "$out_dir/cover_points.txt"
{
  cat "$out_dir/cover_points.txt"
  echo
  echo "Runs"
  cat "$runs_file"
} >> "$out_dir/report.txt"
reached=$(grep -c '^reached ' "$out_dir/cover_points.txt")
total=$(grep -c -E '^(reached|unreached|missing) ' "$out_dir/cover_points.txt")
if ((total == 0)) || grep -q '^missing ' "$out_dir/cover_points.txt"; then
  echo "error: cover points are missing from the coverage data" >&2
  status=1
fi
echo "$reached of $total cover points reached" | tee -a "$out_dir/report.txt"

# every cover point of the home must be reached
home_unreached=$(grep -c -E '^unreached +(dv/coverage/bn_home_cov|rtl/home/)' \
  "$out_dir/cover_points.txt")
if ((home_unreached > 0)); then
  echo "error: $home_unreached cover points of the home node are unreached" >&2
  status=1
fi
# every cover point of the adapter must be reached
d2d_unreached=$(grep -c -E '^unreached +(dv/coverage/bn_d2d_cov|rtl/d2d/)' \
  "$out_dir/cover_points.txt")
if ((d2d_unreached > 0)); then
  echo "error: $d2d_unreached cover points of the adapter are unreached" >&2
  status=1
fi
for part in noc home d2d; do
  echo "$part:"
  grep -E '^ +(line|branch|user) ' "$out_dir/report_$part.txt"
done | tee -a "$out_dir/report.txt"
grep '^unreached ' "$out_dir/cover_points.txt"

echo "report in $out_dir/report.txt, annotated sources in $out_dir/annotated, $((SECONDS - start)) s"
exit $status
