#!/usr/bin/env bash
# ============================================================================
# model_ffmpeg.sh : encode clips with the model, decode with ffmpeg
# ============================================================================
# usage: model_ffmpeg.sh NAME CLIP WIDTHxHEIGHT [key=value ...]
# Keys: qindex, fixed_part and level take comma-separated lists and every
# combination is run. tile_cols_log2 and frames take one value. A level of
# "auto" leaves the choice to the selection function. outcome=CONFIG_ERROR
# expects the model to refuse every frame instead of coding it.
# descriptors=FILE runs the descriptor list of FILE instead of the loops, and
# expect=OUTCOME,... gives the outcome of each frame in order.
# debug_candidates=1 replaces the intra estimation rule with a cycle through
# all ten modes, to check every predictor against the decoder.
set -uo pipefail

name=$1
clip=$2
size=$3
shift 3

qindex_list="40 100 180"
fixed_list="1 2 3 4 5"
level_list="auto"
tiles=0
frames=1
outcome=DONE
descriptors=
expect=
debug_candidates=0
for arg in "$@"; do
    case ${arg%%=*} in
        qindex)         qindex_list=${arg#*=} ;;
        fixed_part)     fixed_list=${arg#*=} ;;
        level)          level_list=${arg#*=} ;;
        tile_cols_log2) tiles=${arg#*=} ;;
        frames)         frames=${arg#*=} ;;
        outcome)        outcome=${arg#*=} ;;
        descriptors)    descriptors=${arg#*=} ;;
        expect)         expect=${arg#*=} ;;
        debug_candidates) debug_candidates=${arg#*=} ;;
        *) echo "TEST FAILED: unknown argument $arg"; exit 1 ;;
    esac
done

root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/model/$name"
model="$root/build/model/wv_model"
width=${size%x*}
height=${size#*x}
mkdir -p "$out"

fail() {
    echo "TEST FAILED: $*"
    exit 1
}

for tool in ffmpeg g++ flock cmp; do
    command -v $tool > /dev/null || fail "$tool not found"
done

# Model binary, rebuilt under a lock when any source is newer
(
    flock 9
    if [ ! -x "$model" ] || [ -n "$(find "$root/dv/model" -newer "$model" \( -name 'wv_model*.cc' -o -name '*.h' \))" ]; then
        g++ -O2 -std=c++17 -o "$model.tmp.$$" "$root"/dv/model/wv_model_*.cc && mv "$model.tmp.$$" "$model"
    fi
) 9> "$root/build/model/.build.lock" || fail "model build"
[ -x "$model" ] || fail "model binary missing"

# Clip, shared by the tests that use it
source="$root/build/model/clips/${clip}_${size}_${frames}.nv12"
(
    flock 9
    [ -s "$source" ] || "$root/dv/tests/cases/gen_clip.sh" "$clip" "$size" "$frames" "$source"
) 9> "$root/build/model/.clips.lock" || fail "clip $clip $size"
[ -s "$source" ] || fail "clip $clip $size is empty"

# Decode the check stream, which shows hidden frames that refresh a slot,
# compare with the recon and measure PSNR against the given frames
check_decode() {
    local tag=$1
    local reference=$2
    # One ffmpeg run decodes the stream and measures PSNR against the
    # source. The psnr filter passes the decoded frames through, and hidden
    # frames give no output, so timestamps pass through unchanged.
    ffmpeg -nostdin -loglevel level+info -y -i "$out/$tag.check.ivf" \
        -f rawvideo -pix_fmt nv12 -s "$size" -framerate 30 -i "$reference" \
        -lavfi "[0:v][1:v]psnr" -fps_mode passthrough -f rawvideo -pix_fmt nv12 "$out/$tag.dec.nv12" \
        > "$out/$tag.ffmpeg.log" 2>&1 \
        || fail "$tag: ffmpeg cannot decode: $(grep -m1 '\[error\]' "$out/$tag.ffmpeg.log")"
    problem=$(grep -E '\[(error|fatal|panic)\]' "$out/$tag.ffmpeg.log"; \
        grep '\[warning\]' "$out/$tag.ffmpeg.log" | grep -v -E '^\[(rawvideo|Parsed_psnr)')
    [ -z "$problem" ] || fail "$tag: ffmpeg reported: $(echo "$problem" | head -1)"
    cmp -s "$out/$tag.dec.nv12" "$out/$tag.check.nv12" \
        || fail "$tag: decoded frames differ from the model's recon ($(cmp "$out/$tag.dec.nv12" "$out/$tag.check.nv12" 2>&1 | head -1))"
    psnr=$(sed -n 's/.*PSNR.* average:\([^ ]*\).*/\1/p' "$out/$tag.ffmpeg.log" | tail -1)
    [ -n "$psnr" ] || fail "$tag: no PSNR from ffmpeg"
}

if [ -n "$descriptors" ]; then
    tag=sequence
    cp "$root/$descriptors" "$out/$tag.cfg" || fail "no descriptor file $descriptors"
    "$model" "$out/$tag.cfg" "$source" "$out/$tag" > "$out/$tag.model.log" 2>&1 \
        || fail "$tag: model: $(tail -1 "$out/$tag.model.log")"
    seen=$(sed -n 's/.*outcome=\([A-Z_]*\).*/\1/p' "$out/$tag.status.txt" | paste -sd, -)
    [ "$seen" = "$expect" ] || fail "$tag: outcomes $seen, expected $expect"

    # Source frames of the frames the check stream shows, for the PSNR
    frame_bytes=$((width * height * 3 / 2))
    : > "$out/$tag.src.nv12"
    index=0
    while read -r line; do
        if [[ $line == *outcome=DONE* ]] && { [[ $line == *show=1* ]] || [[ $line != *refresh=0* ]]; }; then
            dd if="$source" bs=$frame_bytes skip=$index count=1 status=none >> "$out/$tag.src.nv12"
        fi
        index=$((index + 1))
    done < "$out/$tag.status.txt"
    check_decode "$tag" "$out/$tag.src.nv12"

    # With layer_streams, the streams without the upper layers must decode
    # to the recon of the frames they keep
    if grep -q '^layer_streams=1' "$out/$tag.cfg"; then
        layer_streams=$(ls "$out/$tag".layers*.ivf 2> /dev/null)
        [ -n "$layer_streams" ] || fail "$tag: no stream without the upper layers"
        for stream in $layer_streams; do
            ffmpeg -nostdin -v error -y -i "$stream" -fps_mode passthrough -f rawvideo -pix_fmt nv12 \
                "${stream%.ivf}.dec.nv12" > "${stream%.ivf}.ffmpeg.log" 2>&1 \
                || fail "$(basename "$stream"): ffmpeg cannot decode"
            [ -s "${stream%.ivf}.ffmpeg.log" ] && fail "$(basename "$stream"): $(head -1 "${stream%.ivf}.ffmpeg.log")"
            cmp -s "${stream%.ivf}.dec.nv12" "${stream%.ivf}.nv12" \
                || fail "$(basename "$stream"): decoded frames differ from the model's recon"
            echo "$(basename "$stream"): $(( $(stat -c %s "${stream%.ivf}.nv12") / (width * height * 3 / 2) )) frames decode to the recon"
        done
    fi
    echo "$name $tag $(tr '\n' ' ' < "$out/$tag.status.txt")psnr=$psnr"
    echo "TEST PASSED"
    exit 0
fi

qindex_list=${qindex_list//,/ }
fixed_list=${fixed_list//,/ }
level_list=${level_list//,/ }

runs=0
for qindex in $qindex_list; do
    for fixed in $fixed_list; do
        for level in $level_list; do
            tag="q${qindex}_p${fixed}_l${level}"
            config="$out/$tag.cfg"
            {
                echo "width=$width"
                echo "height=$height"
                echo "base_qindex=$qindex"
                echo "fixed_part=$fixed"
                echo "tile_cols_log2=$tiles"
                echo "kf_req=1"
                echo "debug_candidates=$debug_candidates"
                if [ "$level" != auto ]; then
                    echo "level=$level"
                    echo "level_override=1"
                fi
            } > "$config"

            "$model" "$config" "$source" "$out/$tag" > "$out/$tag.model.log" 2>&1 \
                || fail "$tag: model: $(tail -1 "$out/$tag.model.log")"

            if [ "$outcome" != DONE ]; then
                lines=$(wc -l < "$out/$tag.status.txt")
                refused=$(grep -c "outcome=$outcome bytes=0 qindex=0 lf_level=0" "$out/$tag.status.txt")
                [ "$lines" -eq "$frames" ] && [ "$refused" -eq "$frames" ] \
                    || fail "$tag: expected $frames $outcome records, got: $(head -1 "$out/$tag.status.txt")"
                [ -s "$out/$tag.vp9" ] && fail "$tag: a refused frame was coded"
                echo "$name $tag $(tr '\n' ' ' < "$out/$tag.status.txt")"
                runs=$((runs + 1))
                continue
            fi

            check_decode "$tag" "$source"
            echo "$name $tag $(tr '\n' ' ' < "$out/$tag.status.txt")psnr=$psnr"
            runs=$((runs + 1))
        done
    done
done

[ "$runs" -gt 0 ] || fail "no case ran"
echo "TEST PASSED"
