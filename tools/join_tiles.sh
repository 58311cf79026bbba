#!/usr/bin/env bash
# usage: tools/join_tiles.sh OUT TOP_NETLIST BOXES TILE_NETLIST...
# TOP_NETLIST has the tiles as parameterized boxes, and TILE_NETLIST number n is the tile of
# NODE_ID n. Each tile module takes the name that the reference of the top gives its box in BOXES,
# so that the top can later be checked with the same boxes on both sides.
set -euo pipefail

out=$1
top=$2
boxes=$3
shift 3
tiles=("$@")

# box lines: // NAME: bn_tile #(... .NODE_ID(32'shHEX))
mapfile -t entries < <(sed -n -E "s|^// (bn_tile__[0-9a-f]+): (bn_tile #\(.*\.NODE_ID\(32'sh([0-9a-f]+)\)\))$|\1 \3 \2|p" "$boxes")
if [ "${#entries[@]}" -ne "${#tiles[@]}" ]; then
  echo "join_tiles: ${#entries[@]} boxes in $boxes for ${#tiles[@]} tiles" >&2
  exit 1
fi

pairs=()
for entry in "${entries[@]}"; do
  pairs+=("${entry%% *}" "${entry#* * }")
done

# instances of the top take the box names
awk -v pairs="$(printf '%s\n' "${pairs[@]}")" '
  BEGIN {
    count = split(pairs, items, "\n")
    for (i = 1; i + 1 <= count; i += 2) {
      text[items[i + 1] " "] = items[i]
    }
  }
  {
    for (key in text) {
      position = index($0, key)
      if (position > 0) {
        $0 = substr($0, 1, position - 1) text[key] " " substr($0, position + length(key))
        used[key]++
      }
    }
    print
  }
  END {
    for (key in text) {
      if (used[key] != 1) {
        print "join_tiles: box " text[key] " placed " used[key] + 0 " times" > "/dev/stderr"
        exit 1
      }
    }
  }' "$top" > "$out"

for entry in "${entries[@]}"; do
  read -r name hex _ <<< "$entry"
  node=$((16#$hex))
  tile=${tiles[$node]}
  grep -q '^module bn_tile(' "$tile"
  sed -E "s/^module bn_tile\(/module $name(/" "$tile" >> "$out"
done
