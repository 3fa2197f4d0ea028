#!/bin/sh
# usage: porch_cases.sh OUT_DIR WIDTHxHEIGHT FRAMES STRENGTH [FROM X Y W H STEP [ellipse]]
set -eu

if [ $# -ne 4 ] && [ $# -ne 10 ] && { [ $# -ne 11 ] || [ "${11}" != ellipse ]; }; then
  echo "usage: $0 OUT_DIR WIDTHxHEIGHT FRAMES STRENGTH [FROM X Y W H STEP [ellipse]]" >&2
  exit 2
fi
out=$1
size=$2
frames=$3
strength=$4
mkdir -p "$out"

# the still porch, with ffmpeg's Gaussian noise changing in every picture
porch="smptehdbars=s=${size}:r=25,format=yuv420p"
noise="noise=alls=${strength}:allf=t"

if [ $# -eq 4 ]; then
  path="$out/porch_static_s${strength}_${size}.nv12"
  ffmpeg -v error -y -f lavfi -i "${porch},${noise}" -frames:v "$frames" -pix_fmt nv12 \
    -f rawvideo "$path"
  echo "$path"
  exit 0
fi

# a textured figure that appears in picture FROM at (X, Y) and walks STEP pixels to the right
# in every later picture, under the same noise, as a rectangle or as the ellipse inside it
from=$5
x=$6
y=$7
width=$8
height=$9
step=${10}
path="$out/porch_figure_s${strength}_${size}.nv12"
texture="color=c=gray:s=${width}x${height}:r=25,format=yuv420p,geq=lum='128+70*sin(X/2.3)*cos(Y/3.1)':cb=96:cr=160"
if [ $# -eq 11 ]; then
  path="$out/porch_ellipse_s${strength}_${size}.nv12"
  inside="lte(pow(2*X+1-W,2)*H*H+pow(2*Y+1-H,2)*W*W,W*W*H*H)"
  texture="color=c=gray:s=${width}x${height}:r=25,format=yuva420p,geq=lum='128+70*sin(X/2.3)*cos(Y/3.1)':cb=96:cr=160:a='255*${inside}'"
fi
ffmpeg -v error -y -f lavfi -i "${porch}" -f lavfi -i "${texture}" \
  -filter_complex "[0:v][1:v]overlay=x='${x}+${step}*(t*25-${from})':y=${y}:enable='gte(n,${from})',format=yuv420p,${noise}" \
  -frames:v "$frames" -pix_fmt nv12 -f rawvideo "$path"
echo "$path"
