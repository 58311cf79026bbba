#!/usr/bin/env bash
# usage: tools/eq_run.sh WORK_DIR TOP NETLIST STAGES PARAMETERS FILE_LIST
# EQ_LIBS lists the libraries, EQ_MACRO_LIBS those of them whose macros the RTL instantiates, and
# EQ_WALL_S, EQ_THREADS and EQ_MEMORY_GB bound the search. EQ_NET_TOP names the netlist's top where
# it differs from TOP, EQ_REF_OPTIONS adds options to the reference, such as black boxes, and
# EQ_JOB_KEYS adds lines to the job. An empty STAGES runs without hints, and EQ_NO_RESET=1 drops
# the reset from the job, for a design without rst_n.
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
job_edits=()
if [ -n "$stages" ]; then
  cp -r "$stages" "$work_dir/in/stages"
else
  job_edits+=(-e '/^hints:/d')
fi
if [ "${EQ_NO_RESET:-0}" = 1 ]; then
  job_edits+=(-e '/^reset/d')
fi

libs=()
for lib in $EQ_LIBS; do
  cp "$lib" "$work_dir/in/"
  libs+=("'in/$(basename "$lib")'")
done

options=()
for parameter in $parameters; do
  options+=(-G "$parameter")
done
for lib in ${EQ_MACRO_LIBS:-}; do
  options+=(--lib "$lib")
done
for option in ${EQ_REF_OPTIONS:-}; do
  options+=("$option")
done
gatesyn ref --top "$top" "${options[@]}" --findings "$work_dir/in/ref.findings" \
  -o "$work_dir/in/ref.v" -f "$file_list"

lib_list=$(IFS=,; echo "${libs[*]}")
net_top=${EQ_NET_TOP:-$top}
sed -e "s|@TOP@|$top|" -e "s|@LIBS@|${lib_list//,/, }|" -e "s|@THREADS@|${EQ_THREADS:-2}|" \
  -e "s|@NET_TOP@|$net_top|" \
  -e "s|@WALL@|${EQ_WALL_S:-3600}|" -e "s|@MEMORY@|${EQ_MEMORY_GB:-7}|" "${job_edits[@]}" \
  tools/eq_job.yaml > "$work_dir/job.yaml"
if [ -n "${EQ_JOB_KEYS:-}" ]; then
  printf '%s\n' "$EQ_JOB_KEYS" >> "$work_dir/job.yaml"
fi

cd "$work_dir"
start=$SECONDS
status=0
eqcheck --config job.yaml || status=$?
echo "eqcheck $net_top: exit $status after $((SECONDS - start)) s"
exit "$status"
