#!/usr/bin/env bash
# ============================================================================
# search_quality.sh : pruned against exhaustive partition search
# ============================================================================
# usage: search_quality.sh MODEL OUTDIR [JOBS [SEARCH_CTRL [KINDS]]]
# KINDS is "key inter" by default. A key run codes one searched keyframe of a
# clip. An inter run codes a keyframe of fixed 16x16 blocks, the same in both
# searches, and a searched inter frame on LAST of a pan, whose cost is
# compared.
set -uo pipefail

model=$1
out=$2
jobs=${3:-2}
search_ctrl=${4:-0x4E200003}
kinds=${5:-key inter}
root=$(cd "$(dirname "$0")/../.." && pwd)
sizes="640x360 1280x720"
key_clips="testsrc2 mandelbrot smptebars noise"
inter_clips="pan_slow pan_mid pan_mandel"
qindexes="40 100 180"
limit_percent=3

clips_of() {
    if [ "$1" = key ]; then echo "$key_clips"; else echo "$inter_clips"; fi
}

fail() {
    echo "SEARCH QUALITY FAILED: $*"
    exit 1
}

[ -x "$model" ] || fail "model binary $model missing"
command -v ffmpeg > /dev/null || fail "ffmpeg not found"
mkdir -p "$out/clips" || fail "cannot create $out"

# Clips, one frame for a key run and two for an inter run
for kind in $kinds; do
    frames=1
    [ "$kind" = key ] || frames=2
    for size in $sizes; do
        for clip in $(clips_of $kind); do
            source="$out/clips/${clip}_${size}.nv12"
            [ -s "$source" ] || "$root/dv/tests/cases/gen_clip.sh" "$clip" "$size" $frames "$source" \
                || fail "clip $clip $size"
        done
    done
done

# One model run: KIND CLIP SIZE QINDEX EXHAUSTIVE
run_one() {
    local kind=$1 clip=$2 size=$3 qindex=$4 exhaustive=$5
    local tag="${clip}_${size}_q${qindex}_e${exhaustive}"
    {
        echo "width=${size%x*}"
        echo "height=${size#*x}"
        echo "base_qindex=$qindex"
        echo "kf_req=1"
        echo "search_report=1"
        echo "dump_prefix=$OUT/$tag"
        if [ "$kind" = key ]; then
            echo "fixed_part=0"
        else
            echo "fixed_part=3"
            echo "frame"
            echo "kf_req=0"
            echo "fixed_part=0"
            echo "last_slot=0"
            echo "ref_enable=1"
            echo "refresh_flags=0x01"
        fi
        echo "search_ctrl=$SEARCH_CTRL"
        echo "search_exhaustive=$exhaustive"
    } > "$OUT/$tag.cfg"
    if ! "$MODEL" "$OUT/$tag.cfg" "$OUT/clips/${clip}_${size}.nv12" "$OUT/$tag" \
        > "$OUT/$tag.log" 2>&1; then
        echo "$tag: model failed: $(tail -1 "$OUT/$tag.log")" > "$OUT/$tag.error"
    fi
}
export -f run_one
export MODEL=$model OUT=$out SEARCH_CTRL=$search_ctrl

rm -f "$out"/*.search.txt "$out"/*.error
for kind in $kinds; do
    for size in $sizes; do
        for clip in $(clips_of $kind); do
            for qindex in $qindexes; do
                for exhaustive in 1 0; do
                    echo "$kind $clip $size $qindex $exhaustive"
                done
            done
        done
    done
done | xargs -P "$jobs" -n 5 bash -c 'run_one "$@"' _
[ $? -eq 0 ] || fail "a model run could not be started"

errors=$(cat "$out"/*.error 2> /dev/null)
[ -z "$errors" ] || fail "$errors"

# Figures, from the last frame of each run
summary="$out/summary.txt"
printf "%-6s %-11s %-9s %6s %16s %16s %8s\n" frame clip size qindex pruned exhaustive excess% > "$summary"
worst=0
missing=
over=
for kind in $kinds; do
  for size in $sizes; do
    for clip in $(clips_of $kind); do
        for qindex in $qindexes; do
            pruned=$(sed -n 's/.* cost=\([0-9-]*\).*/\1/p' "$out/${clip}_${size}_q${qindex}_e0.search.txt" 2> /dev/null | tail -1)
            full=$(sed -n 's/.* cost=\([0-9-]*\).*/\1/p' "$out/${clip}_${size}_q${qindex}_e1.search.txt" 2> /dev/null | tail -1)
            if [ -z "$pruned" ] || [ -z "$full" ] || [ "$full" -le 0 ]; then
                missing="$missing ${clip}_${size}_q${qindex}"
                continue
            fi
            excess=$(awk -v a="$pruned" -v b="$full" 'BEGIN { printf "%.2f", (a - b) * 100 / b }')
            printf "%-6s %-11s %-9s %6s %16s %16s %8s\n" "$kind" "$clip" "$size" "$qindex" "$pruned" \
                "$full" "$excess" >> "$summary"
            if awk -v e="$excess" -v l="$limit_percent" 'BEGIN { exit !(e > l) }'; then
                over="$over ${clip}_${size}_q${qindex}"
            fi
            worst=$(awk -v e="$excess" -v w="$worst" 'BEGIN { print (e > w) ? e : w }')
        done
    done
  done
done
echo "SEARCH_CTRL $search_ctrl against the exhaustive search" >> "$summary"
cat "$summary"
[ -z "$missing" ] || fail "no cost reported for$missing"
echo "largest excess over the exhaustive search: $worst% (limit $limit_percent%)"
[ -z "$over" ] && echo "SEARCH QUALITY PASSED" || fail "above $limit_percent% for$over"
