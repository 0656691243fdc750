#!/usr/bin/env bash
# ============================================================================
# top_random_seq.sh : random descriptor sequence of key and intra-only frames
# ============================================================================
# usage: top_random_seq.sh SEED FRAMES WIDTHxHEIGHT OUTPUT.cfg [inter] [roi]
# Every descriptor draws its frame type, context fields, partition and
# qindex, and every fourth frame on average changes the rate settings.
# Aborts, register keyframe requests and held pushes are drawn too. With
# inter, two frames in three are inter frames with drawn reference slots,
# and the other ones intra-only. With roi, every frame also draws a searched
# or fixed partition again, ROI_CTRL and seven rectangles, some reaching
# past the frame, with deltas of both signs.
set -euo pipefail

seed=$1
frames=$2
size=$3
output=$4
mix=${5:-intra}
roi=${6:-}
mi_cols=$(( (${size%x*} + 7) / 8 ))
mi_rows=$(( (${size#*x} + 7) / 8 ))
RANDOM=$seed

# Draws run in this shell, never in a command substitution, because bash
# reseeds RANDOM in every subshell and the sequence would change from run to
# run
draw() {
    local list=("$@")
    value=${list[RANDOM % ${#list[@]}]}
}

field() {
    local name=$1
    shift
    draw "$@"
    echo "$name=$value"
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
        field kf_req 0 0 0 0 1
        if [ "$mix" = inter ]; then
            field intra_only 0 0 1
            field last_slot 0 1 2 3 4 5 6 7
            field golden_slot 0 1 2 3 4 5 6 7
            field altref_slot 0 1 2 3 4 5 6 7
            field ref_enable 1 1 3 4 7
        else
            echo "intra_only=1"
        fi
        field refresh_flags 0 1 2 4 8 16 32 64 128 3 255
        field error_res 0 0 0 1
        field refresh_ctx 0 1 1
        field frame_parallel 0 0 1
        field frame_ctx_idx 0 1 2 3
        field reset_ctx 0 1 2 3
        field fixed_part 2 3 3 4
        field base_qindex 40 80 120 160 200
        if [ "$roi" = roi ]; then
            field fixed_part 0 0 3 5
            echo "prune_en=1"
            echo "guard_en=1"
            echo "guard_limit=20000"
            field roi_enable 0 1 1 1
            field roi_count 0 1 2 3 4 7
            for ((r = 0; r < 7; r++)); do
                x0=$((RANDOM % (mi_cols + 1)))
                y0=$((RANDOM % (mi_rows + 1)))
                echo "roi${r}_x0=$x0"
                echo "roi${r}_y0=$y0"
                echo "roi${r}_x1=$((x0 + RANDOM % (mi_cols + 2)))"
                echo "roi${r}_y1=$((y0 + RANDOM % (mi_rows + 2)))"
                echo "roi${r}_delta=$(((RANDOM % 161 - 80) & 255))"
            done
        fi
        if [ $n -eq 0 ] || [ $((RANDOM % 4)) -eq 0 ]; then
            field rc_mode 0 1 1 2
            draw 100 200 400 800
            target=$value
            echo "target_kbps=$target"
            echo "max_kbps=$((target * 3 / 2))"
            field bucket_ms 100 300 1000
            field initial_ms 0 50 100
            if [ $((RANDOM % 2)) -eq 0 ]; then
                echo "layers_m1=1"
                echo "period_m1=1"
                # Layer, refresh flags, and on inter frames LAST in a drawn slot
                if [ "$mix" = inter ]; then
                    word0=$((4 | (RANDOM % 8) << 5 | (RANDOM % 256) << 14))
                    word1=$((5 | (RANDOM % 8) << 5 | (RANDOM % 256) << 14))
                else
                    word0=$(((RANDOM % 256) << 14))
                    word1=$((1 | (RANDOM % 256) << 14))
                fi
                printf 'pattern0=0x%x\npattern1=0x%x\n' "$word0" "$word1"
                echo "layer_kbps0=$((target / 2))"
                echo "layer_kbps1=$target"
            else
                echo "layers_m1=0"
                echo "period_m1=0"
            fi
        fi
        if [ $n -gt 0 ] && [ $((RANDOM % 6)) -eq 0 ]; then
            draw 1 2 3 3
            echo "abort=$value"
            if [ "$value" != 3 ]; then
                echo "hold=1"
            fi
        elif [ $n -gt 0 ] && [ $((RANDOM % 8)) -eq 0 ]; then
            echo "kf_reg=1"
        fi
    done
} > "$output"
