#!/usr/bin/env bash
# ============================================================================
# model_case.sh : check that a top-level input contains its case
# ============================================================================
# usage: model_case.sh CASE
# Codes the clip of the case with its descriptor list and fails unless a
# block of the given frame (1 for the first), as its block line and the line
# below it in PREFIX.items.txt, matches the case's extended regular
# expression. A top-level test on the same input then contains the case.
set -uo pipefail

case $1 in
    mvref3)
        # 32x32 NEARESTMV or NEWMV at mi (8, 16) whose NEARESTMV comes from
        # three mi rows up, on the second frame
        clip=mvref3 size=192x128 frames=2 frame=2
        config=dv/tests/top/cfg/inter_mvref3_192x128.cfg
        pattern='BLOCK mi=8,16 .*shape=32x32 .*INTER ref=[123] mode=[03] .*nearest_from=-3,0$'
        ;;
    static)
        # A whole SB coded as one skipped 64x64 block of vector zero on LAST,
        # on the third frame
        clip=smptebars size=128x64 frames=4 frame=3
        config=dv/tests/top/cfg/inter_static_128x64.cfg
        pattern='BLOCK mi=0,0 size=64 .*skip=1 .*shape=64x64 .*INTER ref=1 mode=[02] mv=0,0 '
        ;;
    occlusion)
        # An ALTREF block where the content returns on the sixth frame
        clip=occlusion size=64x64 frames=6 frame=6
        config=dv/tests/top/cfg/inter_occlusion_64x64.cfg
        pattern='INTER ref=3 '
        ;;
    *)
        echo "TEST FAILED: unknown case $1"
        exit 1
        ;;
esac

root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/model/case_$1"
model="$root/build/model/wv_model"
mkdir -p "$out"

# Model binary, rebuilt under the lock of the other model tests
(
    flock 9
    if [ ! -x "$model" ] || [ -n "$(find "$root/dv/model" -newer "$model" \( -name 'wv_model*.cc' -o -name '*.h' \))" ]; then
        g++ -O2 -std=c++17 -o "$model.tmp.$$" "$root"/dv/model/wv_model_*.cc && mv "$model.tmp.$$" "$model"
    fi
) 9> "$root/build/model/.build.lock" || { echo "TEST FAILED: model build"; exit 1; }

"$root/dv/tests/cases/gen_clip.sh" "$clip" "$size" "$frames" "$out/input.nv12" ||
    { echo "TEST FAILED: clip $clip not rendered"; exit 1; }
{ echo "dump_prefix=$out/dump"; cat "$root/$config"; } > "$out/config.cfg"
rm -f "$out"/dump.*
"$model" "$out/config.cfg" "$out/input.nv12" "$out/model" ||
    { echo "TEST FAILED: the model did not code the input"; exit 1; }

found=$(awk -v want="$frame" '/^SB row=0 col=0$/ { n++ }
    n == want && /BLOCK/ { block = $0; getline detail; print block " |" detail }' \
    "$out/dump.items.txt" | grep -cE "$pattern")
if [ "$found" -eq 0 ]; then
    echo "TEST FAILED: no block of frame $frame matches $pattern"
    exit 1
fi
echo "$found block(s) of frame $frame match $pattern"
echo "TEST PASSED"
