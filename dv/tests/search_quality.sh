#!/usr/bin/env bash
# ============================================================================
# search_quality.sh : pruned against exhaustive partition search
# ============================================================================
# usage: search_quality.sh MODEL OUTDIR [JOBS [SEARCH_CTRL]]
set -uo pipefail

model=$1
out=$2
jobs=${3:-2}
search_ctrl=${4:-0x4E200003}
root=$(cd "$(dirname "$0")/../.." && pwd)
sizes="640x360 1280x720"
clips="testsrc2 mandelbrot smptebars noise"
qindexes="40 100 180"
limit_percent=3

fail() {
    echo "SEARCH QUALITY FAILED: $*"
    exit 1
}

[ -x "$model" ] || fail "model binary $model missing"
command -v ffmpeg > /dev/null || fail "ffmpeg not found"
mkdir -p "$out/clips" || fail "cannot create $out"

# Clips
for size in $sizes; do
    for clip in $clips; do
        source="$out/clips/${clip}_${size}.nv12"
        [ -s "$source" ] || "$root/dv/tests/cases/gen_clip.sh" "$clip" "$size" 1 "$source" \
            || fail "clip $clip $size"
    done
done

# One model run: CLIP SIZE QINDEX EXHAUSTIVE
run_one() {
    local clip=$1 size=$2 qindex=$3 exhaustive=$4
    local tag="${clip}_${size}_q${qindex}_e${exhaustive}"
    {
        echo "width=${size%x*}"
        echo "height=${size#*x}"
        echo "base_qindex=$qindex"
        echo "fixed_part=0"
        echo "kf_req=1"
        echo "search_ctrl=$SEARCH_CTRL"
        echo "search_exhaustive=$exhaustive"
        echo "search_report=1"
        echo "dump_prefix=$OUT/$tag"
    } > "$OUT/$tag.cfg"
    if ! "$MODEL" "$OUT/$tag.cfg" "$OUT/clips/${clip}_${size}.nv12" "$OUT/$tag" \
        > "$OUT/$tag.log" 2>&1; then
        echo "$tag: model failed: $(tail -1 "$OUT/$tag.log")" > "$OUT/$tag.error"
    fi
}
export -f run_one
export MODEL=$model OUT=$out SEARCH_CTRL=$search_ctrl

rm -f "$out"/*.search.txt "$out"/*.error
for size in $sizes; do
    for clip in $clips; do
        for qindex in $qindexes; do
            for exhaustive in 1 0; do
                echo "$clip $size $qindex $exhaustive"
            done
        done
    done
done | xargs -P "$jobs" -n 4 bash -c 'run_one "$@"' _
[ $? -eq 0 ] || fail "a model run could not be started"

errors=$(cat "$out"/*.error 2> /dev/null)
[ -z "$errors" ] || fail "$errors"

# Figures
summary="$out/summary.txt"
printf "%-11s %-9s %6s %16s %16s %8s\n" clip size qindex pruned exhaustive excess% > "$summary"
worst=0
missing=
over=
for size in $sizes; do
    for clip in $clips; do
        for qindex in $qindexes; do
            pruned=$(sed -n 's/.* cost=\([0-9-]*\).*/\1/p' "$out/${clip}_${size}_q${qindex}_e0.search.txt" 2> /dev/null)
            full=$(sed -n 's/.* cost=\([0-9-]*\).*/\1/p' "$out/${clip}_${size}_q${qindex}_e1.search.txt" 2> /dev/null)
            if [ -z "$pruned" ] || [ -z "$full" ] || [ "$full" -le 0 ]; then
                missing="$missing ${clip}_${size}_q${qindex}"
                continue
            fi
            excess=$(awk -v a="$pruned" -v b="$full" 'BEGIN { printf "%.2f", (a - b) * 100 / b }')
            printf "%-11s %-9s %6s %16s %16s %8s\n" "$clip" "$size" "$qindex" "$pruned" "$full" \
                "$excess" >> "$summary"
            if awk -v e="$excess" -v l="$limit_percent" 'BEGIN { exit !(e > l) }'; then
                over="$over ${clip}_${size}_q${qindex}"
            fi
            worst=$(awk -v e="$excess" -v w="$worst" 'BEGIN { print (e > w) ? e : w }')
        done
    done
done
echo "SEARCH_CTRL $search_ctrl against the exhaustive search" >> "$summary"
cat "$summary"
[ -z "$missing" ] || fail "no cost reported for$missing"
echo "largest excess over the exhaustive search: $worst% (limit $limit_percent%)"
[ -z "$over" ] && echo "SEARCH QUALITY PASSED" || fail "above $limit_percent% for$over"
