#!/bin/sh
# usage: model/run.sh [CONST=VALUE ...]
# Each argument overrides one constant of drain.m, e.g. SWEEPS_NEEDED=1.
set -eu

here=$(cd "$(dirname "$0")" && pwd)
out=${BUILD_DIR:-$here/../build/model}
mkdir -p "$out"

name=drain
cp "$here/drain.m" "$out/$name.m"
for setting in "$@"; do
  const=${setting%%=*}
  value=${setting#*=}
  grep -q "^  $const: " "$out/$name.m" || { echo "unknown constant $const" >&2; exit 2; }
  sed -i "s/^  $const: .*;/  $const: $value;/" "$out/$name.m"
done

# the model checker is the Debian package rumur
if ! command -v rumur >/dev/null; then
  DEBIAN_FRONTEND=noninteractive apt-get install -y rumur >/dev/null || {
    apt-get update >/dev/null && DEBIAN_FRONTEND=noninteractive apt-get install -y rumur >/dev/null
  }
fi

# one thread: the liveness pass runs slower with more
rumur --deadlock-detection off --threads 1 --pack-state off \
  --output "$out/$name.c" "$out/$name.m"
cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

status=0
timeout 300 "$out/$name" > "$out/$name.log" 2>&1 || status=$?
tail -n 12 "$out/$name.log"
if [ "$status" -eq 124 ]; then
  echo "model run passed five minutes" >&2
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
  echo "model check failed, trace in $out/$name.log" >&2
  exit 1
fi
