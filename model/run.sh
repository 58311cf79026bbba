#!/bin/sh
# usage: model/run.sh [MODEL] [CONST=VALUE ...]
# MODEL is drain, home_msg, home_pipe, d2d_link or d2d_pipe. Each CONST=VALUE overrides one
# constant of the model, e.g. model/run.sh drain SWEEPS_NEEDED=1. Without arguments every model
# runs as committed, and each home and die-to-die model runs again in the cut-down configurations
# that cover what the first leaves out.
set -eu

here=$(cd "$(dirname "$0")" && pwd)
out=${BUILD_DIR:-$here/../build/model}
mkdir -p "$out"

# the model checker is the Debian package rumur
if ! command -v rumur >/dev/null; then
  DEBIAN_FRONTEND=noninteractive apt-get install -y rumur >/dev/null || {
    apt-get update >/dev/null && DEBIAN_FRONTEND=noninteractive apt-get install -y rumur >/dev/null
  }
fi

# check one model: run_model NAME TAG [CONST=VALUE ...]
run_model() {
  name=$1
  tag=$2
  shift 2
  [ -f "$here/$name.m" ] || { echo "unknown model $name" >&2; exit 2; }
  cp "$here/$name.m" "$out/$tag.m"
  for setting in "$@"; do
    const=${setting%%=*}
    value=${setting#*=}
    grep -q "^  $const: " "$out/$tag.m" || { echo "unknown constant $const of $name" >&2; exit 2; }
    sed -i "s/^  $const: .*;/  $const: $value;/" "$out/$tag.m"
  done

  # one thread: the liveness pass runs slower with more
  rumur --deadlock-detection off --threads 1 --pack-state off \
    --output "$out/$tag.c" "$out/$tag.m"
  cc -O2 -mcx16 -o "$out/$tag" "$out/$tag.c" -lpthread

  echo "== $name $*"
  status=0
  timeout 300 "$out/$tag" > "$out/$tag.log" 2>&1 || status=$?
  tail -n 12 "$out/$tag.log"
  if [ "$status" -eq 124 ]; then
    echo "$name: model run passed five minutes" >&2
    exit 1
  fi
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$tag.log"; then
    echo "$name: model check failed, trace in $out/$tag.log" >&2
    exit 1
  fi
}

# constants alone keep the drain model as the default
case "${1:-}" in
  "")
    run_model drain drain
    run_model home_msg home_msg
    run_model home_msg home_msg_mo2 CACHES=2 MAX_OUT=2
    run_model home_pipe home_pipe
    run_model home_pipe home_pipe_free BINV_KEPT=2 MAX_FREE=2 WAY_WAITS=false
    run_model home_pipe home_pipe_full SET0_LINES=4 FAR_LINE=false ENTRY_WAITS=true
    run_model d2d_link d2d_link
    run_model d2d_link d2d_link_wrap TRAINING=false TOTAL_FLITS=4
    run_model d2d_link d2d_link_two TRAINING=false IN_FLIGHT=2
    run_model d2d_link d2d_link_reset RESETS=true RETRAIN_REWINDS=0
    run_model d2d_pipe d2d_pipe
    run_model d2d_pipe d2d_pipe_long WINDOW=16 SEQ_SPACE=32 WINDOW_LIMIT=16 FRAMES=40 ERRORS=3
    run_model d2d_pipe d2d_pipe_gaps GAPS=true FRAMES=8 ERRORS=2
    ;;
  *=*)
    run_model drain drain "$@"
    ;;
  *)
    name=$1
    shift
    run_model "$name" "$name" "$@"
    ;;
esac
