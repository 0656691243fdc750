#!/usr/bin/env bash
# ============================================================================
# rc_figures.sh : bitrate and bucket figures of the model's rate control
# ============================================================================
# usage: rc_figures.sh MODEL [SIZE ...]
# Encodes 90 frames of each clip at each size in CBR at three bitrates and in
# capped VBR, then measures the bitrate against the target and replays the
# leaky bucket from the coded sizes. Inter frames are not built, so every
# 30th frame is a keyframe and the others are hidden intra-only frames.
set -uo pipefail

model=$1
shift
sizes=${*:-640x360 1280x720}
root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/rc_figures"
frames=90
frame_dur=33333
bucket_ms=1000
initial_ms=500
tolerance=5
mkdir -p "$out"

fail() {
    echo "rc_figures: $*"
    exit 2
}

[ -x "$model" ] || fail "no model at $model"

# Descriptors: keyframes at 0, 30 and 60, hidden intra-only frames between
write_config() {
    local config=$1 width=$2 height=$3 mode=$4 target=$5 peak=$6
    {
        echo "width=$width"
        echo "height=$height"
        echo "fixed_part=2"
        echo "rc_mode=$mode"
        echo "base_qindex=120"
        echo "min_qindex=8"
        echo "max_qindex=255"
        echo "target_kbps=$target"
        echo "max_kbps=$peak"
        echo "frame_dur=$frame_dur"
        echo "bucket_ms=$bucket_ms"
        echo "initial_ms=$initial_ms"
        echo "refresh_ctx=1"
        for ((n = 0; n < 61; n++)); do
            [ $n -gt 0 ] && echo "frame"
            echo "tag=$n"
            if ((n % 30 == 0)); then
                echo "kf_req=1"
                echo "intra_only=0"
            else
                echo "kf_req=0"
                echo "intra_only=1"
                echo "refresh_flags=0x01"
            fi
        done
    } > "$config"
}

# Bitrate over the run, and the bucket replayed from the coded sizes: a kept
# frame that takes the level past the bucket size is an overflow that was not
# declared as a drop
measure() {
    local status=$1 target=$2 peak=$3 mode=$4
    awk -v target="$target" -v peak="$peak" -v mode="$mode" -v dur="$frame_dur" \
        -v size_ms="$bucket_ms" -v initial_ms="$initial_ms" -v tolerance="$tolerance" '
    {
        for (i = 1; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
        frames++
        if (f["outcome"] == "DONE") {
            bytes += f["bytes"]
            bits = f["bytes"] * 8000
            level = (level < size ? level : size) + bits - drain
            if (level > size) overflows++
        } else if (f["outcome"] == "DROPPED") {
            drops++
            level = (level < size ? level : size) - drain
        } else {
            others++
            next
        }
        if (level < 0) level = 0
        if (level > size) level = size
        if (f["qindex"] < qmin) qmin = f["qindex"]
        if (f["qindex"] > qmax) qmax = f["qindex"]
    }
    BEGIN {
        rate = (mode == 2) ? peak : target
        drain = rate * dur
        size = size_ms * rate * 1000
        level = initial_ms * rate * 1000
        if (level > size) level = size
        qmin = 255
        qmax = 0
    }
    END {
        kbps = bytes * 8 / (frames * dur / 1000)
        deviation = 100 * (kbps - target) / target
        verdict = (deviation <= tolerance && deviation >= -tolerance && overflows == 0 && others == 0) ? "met" : "MISSED"
        printf "%9.0f %9.0f %+7.2f%% %5d %9d %4d-%-4d %s\n", target, kbps, deviation, drops + 0, overflows + 0, qmin, qmax, verdict
    }' "$status"
}

printf "%-9s %-9s %-8s %9s %9s %8s %5s %9s %9s %s\n" size clip mode "target" "kbit/s" "error" drops overflows qindex result
missed=0
for size in $sizes; do
    width=${size%x*}
    height=${size#*x}
    scale=$(((width * height + 640 * 360 / 2) / (640 * 360)))
    for clip in testsrc2 pan; do
        source="$out/${clip}_${size}_${frames}.nv12"
        [ -s "$source" ] || "$root/dv/tests/cases/gen_clip.sh" "$clip" "$size" "$frames" "$source" \
            || fail "clip $clip $size"
        for run in "cbr_low 1 1000 1000" "cbr_mid 1 2000 2000" "cbr_high 1 4000 4000" "vbr 2 2000 3000"; do
            read -r name mode target peak <<< "$run"
            target=$((target * scale))
            peak=$((peak * scale))
            tag="${size}_${clip}_${name}"
            write_config "$out/$tag.cfg" "$width" "$height" "$mode" "$target" "$peak"
            "$model" "$out/$tag.cfg" "$source" "$out/$tag" > "$out/$tag.log" 2>&1 \
                || fail "$tag: model: $(tail -1 "$out/$tag.log")"
            [ "$(wc -l < "$out/$tag.status.txt")" -eq $frames ] || fail "$tag: not $frames status lines"
            line=$(measure "$out/$tag.status.txt" "$target" "$peak" "$mode")
            printf "%-9s %-9s %-8s %s\n" "$size" "$clip" "$name" "$line"
            [[ $line == *MISSED* ]] && missed=$((missed + 1))
        done
    done
done
echo "$missed runs missed the specification's 5% bitrate or bucket limit"
[ $missed -eq 0 ]
