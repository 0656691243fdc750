#!/usr/bin/env bash
# ============================================================================
# top_model.sh : run the encoder model on one frame description
# ============================================================================
# usage: top_model.sh CONFIG INPUT.nv12 PREFIX
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
model="$root/build/top/model/wv_model"
mkdir -p "$root/build/top/model"

# Rebuilt under a lock when a source is newer, because tests run in parallel
(
    flock 9
    if [ ! -x "$model" ] || [ -n "$(find "$root/dv/model" -newer "$model" \( -name '*.cc' -o -name '*.h' \))" ]; then
        g++ -O2 -std=c++17 -o "$model.tmp.$$" $(ls "$root"/dv/model/wv_model_*.cc) && mv "$model.tmp.$$" "$model"
    fi
) 9> "$root/build/top/model/.lock"
[ -x "$model" ] || { echo "top_model: model binary missing" >&2; exit 2; }

# The MV field of every coded frame goes to PREFIX.mvf.bin for the testbench
{ echo "mv_field=1"; cat "$1"; } > "$3.cfg" || { echo "top_model: cannot write $3.cfg"; exit 1; }
"$model" "$3.cfg" "$2" "$3" > "$3.model.log" 2>&1 || { echo "top_model: $(tail -1 "$3.model.log")"; exit 1; }
