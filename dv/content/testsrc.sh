#!/bin/sh
# Raw 4:2:0 frames of testsrc2, clean and through the noise filter, at 8 and 10 bits
# usage: testsrc.sh DIR WIDTH HEIGHT FRAMES
set -eu
dir=$1
width=$2
height=$3
frames=$4
mkdir -p "$dir"

make_raw() {
  out=$dir/$1
  [ -s "$out" ] && return 0
  ffmpeg -nostdin -loglevel error -y -f lavfi -i "testsrc2=size=${width}x${height}:rate=30" \
    -frames:v "$frames" $2 -pix_fmt "$3" -f rawvideo "$out.$$"
  mv "$out.$$" "$out"
}

noise="-vf noise=alls=24:allf=t+u"
make_raw "testsrc2_${width}x${height}_8.yuv" "" yuv420p
make_raw "testsrc2_noise_${width}x${height}_8.yuv" "$noise" yuv420p
make_raw "testsrc2_${width}x${height}_10.yuv" "" yuv420p10le
make_raw "testsrc2_noise_${width}x${height}_10.yuv" "$noise" yuv420p10le
