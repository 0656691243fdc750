#!/usr/bin/env bash
# ============================================================================
# top_random_seq.sh : random descriptor sequence of key and intra-only frames
# ============================================================================
# usage: top_random_seq.sh SEED FRAMES WIDTHxHEIGHT OUTPUT.cfg
# Every descriptor draws its frame type, context fields, partition and
# qindex, and every fourth frame on average changes the rate settings.
# Aborts, register keyframe requests and held pushes are drawn too.
set -euo pipefail

seed=$1
frames=$2
size=$3
output=$4
RANDOM=$seed

pick() {
    local list=($*)
    echo "${list[RANDOM % ${#list[@]}]}"
}

{
    echo "# random sequence, seed $seed"
    echo "width=${size%x*}"
    echo "height=${size#*x}"
    echo "frame_dur=33333"
    echo "min_qindex=20"
    echo "max_qindex=230"
    for ((n = 0; n < frames; n++)); do
        [ $n -gt 0 ] && echo "frame"
        echo "tag=$((n + 1))"
        echo "kf_req=$(pick 0 0 0 0 1)"
        echo "intra_only=1"
        echo "refresh_flags=$(pick 0 1 2 4 8 16 32 64 128 3 255)"
        echo "error_res=$(pick 0 0 0 1)"
        echo "refresh_ctx=$(pick 0 1 1)"
        echo "frame_parallel=$(pick 0 0 1)"
        echo "frame_ctx_idx=$(pick 0 1 2 3)"
        echo "reset_ctx=$(pick 0 1 2 3)"
        echo "fixed_part=$(pick 2 3 3 4)"
        echo "base_qindex=$(pick 40 80 120 160 200)"
        if [ $n -eq 0 ] || [ $((RANDOM % 4)) -eq 0 ]; then
            mode=$(pick 0 1 1 2)
            target=$(pick 100 200 400 800)
            echo "rc_mode=$mode"
            echo "target_kbps=$target"
            echo "max_kbps=$((target * 3 / 2))"
            echo "bucket_ms=$(pick 100 300 1000)"
            echo "initial_ms=$(pick 0 50 100)"
            if [ $((RANDOM % 2)) -eq 0 ]; then
                echo "layers_m1=1"
                echo "period_m1=1"
                echo "pattern0=0x$(printf %x $(((RANDOM % 256) << 14)))"
                echo "pattern1=0x$(printf %x $((1 | ((RANDOM % 256) << 14))))"
                echo "layer_kbps0=$((target / 2))"
                echo "layer_kbps1=$target"
            else
                echo "layers_m1=0"
                echo "period_m1=0"
            fi
        fi
        if [ $n -gt 0 ] && [ $((RANDOM % 6)) -eq 0 ]; then
            phase=$(pick 1 2 3 3)
            echo "abort=$phase"
            [ "$phase" != 3 ] && echo "hold=1"
        elif [ $n -gt 0 ] && [ $((RANDOM % 8)) -eq 0 ]; then
            echo "kf_reg=1"
        fi
    done
} > "$output"
