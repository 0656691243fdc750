#!/usr/bin/env bash
# ============================================================================
# rc_figures.sh : bitrate and bucket figures of the model's rate control
# ============================================================================
# usage: rc_figures.sh MODEL [SIZE ...]
# JOBS sets the number of model runs in parallel (2 by default), and CLIPS
# and RUNS can name a subset of the clips and runs.
set -uo pipefail

model=$1
shift
sizes=${*:-640x360 1280x720}
jobs=${JOBS:-2}
clips=${CLIPS:-testsrc2 pan}
run_names=${RUNS:-cbr_low cbr_mid cbr_high vbr layers}
root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/rc_figures"
frames=90
frame_dur=33333
bucket_ms=1000
initial_ms=500
tolerance=5
search_ctrl=0x4E200003
mkdir -p "$out"

fail() {
    echo "rc_figures: $*"
    exit 2
}

[ -x "$model" ] || fail "no model at $model"

# ----------------------------------------------------------------------------
# Descriptors
# ----------------------------------------------------------------------------
# One keyframe, then inter frames on LAST in slot 0. The layer run takes the
# pattern 0, 2, 1, 2, in which layer 0 refreshes slot 0, layer 1 slot 1 and
# layer 2 nothing.
write_config() {
    local config=$1 width=$2 height=$3 mode=$4 target=$5 peak=$6 layers=$7
    {
        echo "width=$width"
        echo "height=$height"
        echo "fixed_part=0"
        echo "search_ctrl=$search_ctrl"
        echo "rc_mode=$mode"
        echo "base_qindex=120"
        echo "min_qindex=8"
        echo "max_qindex=255"
        echo "target_kbps=${target##*,}"
        echo "max_kbps=$peak"
        echo "frame_dur=$frame_dur"
        echo "bucket_ms=$bucket_ms"
        echo "initial_ms=$initial_ms"
        echo "refresh_ctx=1"
        if [ "$layers" -gt 1 ]; then
            local rates
            IFS=, read -r -a rates <<< "$target"
            echo "layers_m1=2"
            echo "period_m1=3"
            echo "pattern0=0x4004"
            echo "pattern1=0x0006"
            echo "pattern2=0x8005"
            echo "pattern3=0x0126"
            echo "layer_kbps0=${rates[0]}"
            echo "layer_kbps1=${rates[1]}"
            echo "layer_kbps2=${rates[2]}"
        fi
        echo "kf_req=1"
        echo "tag=0"
        echo "frame"
        echo "kf_req=0"
        echo "intra_only=0"
        echo "ref_enable=1"
        echo "last_slot=0"
        echo "golden_slot=0"
        echo "altref_slot=0"
        echo "refresh_flags=0x01"
        for ((n = 1; n < frames; n++)); do
            [ $n -gt 1 ] && echo "frame"
            echo "tag=$n"
        done
    } > "$config"
}

# ----------------------------------------------------------------------------
# Measurement
# ----------------------------------------------------------------------------
# For each bucket l, the bitrate of the frames of layers 0 to l over all 90
# frames, dropped frames counting as 0 bytes, and the bucket replayed from
# the coded sizes. A kept frame that takes a level past its bucket size is an
# overflow that was not declared as a drop.
measure() {
    local status=$1 targets=$2 peak=$3 mode=$4
    awk -v targets="$targets" -v peak="$peak" -v mode="$mode" -v dur="$frame_dur" \
        -v size_ms="$bucket_ms" -v initial_ms="$initial_ms" -v tolerance="$tolerance" '
    BEGIN {
        layers = split(targets, target, ",")
        for (l = 1; l <= layers; l++) {
            rate[l] = (mode == 2) ? target[l] + peak - target[layers] : target[l]
            drain[l] = rate[l] * dur
            size[l] = size_ms * rate[l] * 1000
            level[l] = initial_ms * rate[l] * 1000
            if (level[l] > size[l]) level[l] = size[l]
            qmin[l] = 255
            qmax[l] = 0
        }
    }
    {
        delete f
        for (i = 1; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
        if (!("outcome" in f) || !("layer" in f) || !("bytes" in f)) { unparsed++; next }
        frames++
        k = f["layer"] + 1
        if (f["outcome"] != "DONE" && f["outcome"] != "DROPPED") { others++; next }
        for (l = 1; l <= layers; l++) {
            charge = 0
            if (k <= l) {
                if (f["outcome"] == "DONE") {
                    bytes[l] += f["bytes"]
                    charge = f["bytes"] * 8000
                } else {
                    drops[l]++
                }
                if (f["qindex"] < qmin[l]) qmin[l] = f["qindex"]
                if (f["qindex"] > qmax[l]) qmax[l] = f["qindex"]
            }
            level[l] = (level[l] < size[l] ? level[l] : size[l]) + charge - drain[l]
            if (level[l] > size[l]) overflows[l]++
            if (level[l] < 0) level[l] = 0
            if (level[l] > size[l]) level[l] = size[l]
        }
    }
    END {
        for (l = 1; l <= layers; l++) {
            kbps = frames ? bytes[l] * 8 / (frames * dur / 1000) : 0
            deviation = 100 * (kbps - target[l]) / target[l]
            met = deviation <= tolerance && deviation >= -tolerance && overflows[l] == 0 && \
                  others == 0 && unparsed == 0 && frames > 0
            printf "%d %9.0f %9.0f %+7.2f%% %5d %9d %4d-%-4d %s\n", l - 1, target[l], kbps, \
                deviation, drops[l] + 0, overflows[l] + 0, qmin[l], qmax[l], met ? "met" : "MISSED"
        }
    }' "$status"
}

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# name, rc_mode, target (or the three layer targets), peak and layers, in
# kbit/s at 640x360 and scaled by the pixel count for other sizes
runs=("cbr_low 1 1000 1000 1" "cbr_mid 1 2000 2000 1" "cbr_high 1 4000 4000 1"
    "vbr 2 2000 3000 1" "layers 1 1000,1500,2000 2000 3")

run_model() {
    local tag=$1
    "$model" "$out/$tag.cfg" "$2" "$out/$tag" > "$out/$tag.log" 2>&1
    echo $? > "$out/$tag.rc"
}

tags=()
for size in $sizes; do
    width=${size%x*}
    height=${size#*x}
    pixels=$((width * height))
    for clip in $clips; do
        source="$out/${clip}_${size}_${frames}.nv12"
        [ -s "$source" ] || "$root/dv/tests/cases/gen_clip.sh" "$clip" "$size" "$frames" "$source" \
            || fail "clip $clip $size"
        for run in "${runs[@]}"; do
            read -r name mode target peak layers <<< "$run"
            [[ " $run_names " == *" $name "* ]] || continue
            scaled=""
            for rate in ${target//,/ }; do
                scaled+="${scaled:+,}$(((rate * pixels + 115200) / 230400))"
            done
            tag="${size}_${clip}_${name}"
            peak=$(((peak * pixels + 115200) / 230400))
            write_config "$out/$tag.new.cfg" "$width" "$height" "$mode" "$scaled" "$peak" "$layers"
            tags+=("$tag|$size|$clip|$name|$mode|$scaled|$peak")

            # A finished run of the same configuration, model and clip is kept
            if cmp -s "$out/$tag.new.cfg" "$out/$tag.cfg" && [ "$(cat "$out/$tag.rc" 2>/dev/null)" = 0 ] \
                && [ "$out/$tag.status.txt" -nt "$model" ] && [ "$out/$tag.status.txt" -nt "$source" ]; then
                rm -f "$out/$tag.new.cfg"
                continue
            fi
            mv "$out/$tag.new.cfg" "$out/$tag.cfg"
            rm -f "$out/$tag.rc" "$out/$tag.status.txt"
            while (($(jobs -rp | wc -l) >= jobs)); do
                wait -n
            done
            run_model "$tag" "$source" &
        done
    done
done
wait

printf "%-9s %-9s %-8s %-5s %9s %9s %8s %5s %9s %9s %s\n" size clip mode layer target kbit/s \
    error drops overflows qindex result
missed=0
for entry in "${tags[@]}"; do
    IFS='|' read -r tag size clip name mode targets peak <<< "$entry"
    [ "$(cat "$out/$tag.rc" 2>/dev/null)" = 0 ] || fail "$tag: model: $(tail -1 "$out/$tag.log")"
    [ "$(wc -l < "$out/$tag.status.txt")" -eq $frames ] || fail "$tag: not $frames status lines"
    while read -r line; do
        printf "%-9s %-9s %-8s %s\n" "$size" "$clip" "$name" "$line"
        [[ $line == *MISSED* ]] && missed=$((missed + 1))
    done < <(measure "$out/$tag.status.txt" "$targets" "$peak" "$mode")
done
echo "$missed figures missed the specification's 5% bitrate or bucket limit"
[ $missed -eq 0 ]
