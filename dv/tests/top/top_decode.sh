#!/usr/bin/env bash
# ============================================================================
# top_decode.sh : decode a test stream and compare with the encoder's recon
# ============================================================================
# usage: top_decode.sh STREAM.ivf RECON.nv12 SOURCE.nv12 WIDTHxHEIGHT [FRAMES]
# FRAMES lists the source frames of the shown frames, comma-separated, and
# defaults to the first source frame.
set -uo pipefail

ivf=$1
recon=$2
source=$3
size=$4
frames=${5:-0}
decoded="${ivf%.ivf}.dec.nv12"
reference="${ivf%.ivf}.src.nv12"
log="${ivf%.ivf}.ffmpeg.log"

fail() {
    echo "decode check: $*"
    exit 1
}

command -v ffmpeg > /dev/null || fail "ffmpeg not found"
[ -s "$ivf" ] || fail "$ivf missing or empty"

# Hidden frames give no output, so timestamps are passed through unchanged
ffmpeg -v error -nostdin -y -i "$ivf" -fps_mode passthrough -f rawvideo -pix_fmt nv12 "$decoded" \
    > "$log" 2>&1 || fail "ffmpeg cannot decode $ivf: $(head -1 "$log")"
[ -s "$log" ] && fail "ffmpeg reported: $(head -1 "$log")"
[ -s "$decoded" ] || fail "ffmpeg decoded nothing from $ivf"
cmp -s "$decoded" "$recon" \
    || fail "decoded frames differ from the recon buffer ($(cmp "$decoded" "$recon" 2>&1 | head -1))"

# Source frames of the shown frames
width=${size%x*}
height=${size#*x}
frame_bytes=$((width * height * 3 / 2))
: > "$reference"
for index in ${frames//,/ }; do
    dd if="$source" bs=$frame_bytes skip="$index" count=1 status=none >> "$reference" \
        || fail "no source frame $index"
done
[ "$(stat -c %s "$reference")" -eq "$(stat -c %s "$decoded")" ] \
    || fail "$(stat -c %s "$decoded") decoded bytes for source frames $frames"

psnr=$(ffmpeg -nostdin -v info -f rawvideo -pix_fmt nv12 -s "$size" -i "$reference" \
    -f rawvideo -pix_fmt nv12 -s "$size" -i "$decoded" \
    -lavfi psnr -f null - 2>&1 | sed -n 's/.*PSNR.* average:\([^ ]*\).*/\1/p' | tail -1)
[ -n "$psnr" ] || fail "no PSNR from ffmpeg"
echo "decode check: ffmpeg output equals the recon, psnr $psnr dB against the source"
