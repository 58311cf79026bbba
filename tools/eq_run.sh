#!/usr/bin/env bash
# usage: tools/eq_run.sh WORK_DIR TOP NETLIST STAGES PARAMETERS FILE_LIST
# EQ_LIBS lists the libraries, EQ_WALL_S, EQ_THREADS and EQ_MEMORY_GB bound the search.
set -euo pipefail

work_dir=$1
top=$2
netlist=$3
stages=$4
parameters=$5
file_list=$6

# the checker refuses inputs in its own folder and paths through links
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$netlist" "$work_dir/in/net.v"
cp -r "$stages" "$work_dir/in/stages"

libs=()
for lib in $EQ_LIBS; do
  cp "$lib" "$work_dir/in/"
  libs+=("'in/$(basename "$lib")'")
done

options=()
for parameter in $parameters; do
  options+=(-G "$parameter")
done
gatesyn ref --top "$top" "${options[@]}" --findings "$work_dir/in/ref.findings" \
  -o "$work_dir/in/ref.v" -f "$file_list"

lib_list=$(IFS=,; echo "${libs[*]}")
sed -e "s|@TOP@|$top|" -e "s|@LIBS@|${lib_list//,/, }|" -e "s|@THREADS@|${EQ_THREADS:-2}|" \
  -e "s|@WALL@|${EQ_WALL_S:-3600}|" -e "s|@MEMORY@|${EQ_MEMORY_GB:-7}|" \
  tools/eq_job.yaml > "$work_dir/job.yaml"

cd "$work_dir"
start=$SECONDS
status=0
eqcheck --config job.yaml || status=$?
echo "eqcheck $top: exit $status after $((SECONDS - start)) s"
exit "$status"
