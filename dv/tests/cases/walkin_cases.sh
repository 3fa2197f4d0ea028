#!/bin/sh
# usage: walkin_cases.sh OUT_DIR WIDTHxHEIGHT STRENGTH FROM X Y W H STEP WALK SWAY
set -eu

if [ $# -ne 11 ]; then
  echo "usage: $0 OUT_DIR WIDTHxHEIGHT STRENGTH FROM X Y W H STEP WALK SWAY" >&2
  exit 2
fi
out=$1
size=$2
strength=$3
from=$4
x=$5
y=$6
width=$7
height=$8
step=$9
walk=${10}
sway=${11}
mkdir -p "$out"

# A textured figure appears in picture FROM at (X, Y) and walks STEP pixels to the right in each
# of WALK pictures. It then stands at the door for ten pictures, SWAY pixels to the right of where
# it stopped in every other one, so that it moves a little in each of them.
frames=$((from + walk + 10))
stop=$((x + step * (walk - 1)))
porch="smptehdbars=s=${size}:r=25,format=yuv420p"
noise="noise=alls=${strength}:allf=t"
texture="color=c=gray:s=${width}x${height}:r=25,format=yuv420p,geq=lum='128+70*sin(X/2.3)*cos(Y/3.1)':cb=96:cr=160"
n="(t*25-${from})"
place="if(lt(${n},${walk}),${x}+${step}*${n},${stop}+${sway}*mod(${n}-${walk}+1,2))"
path="$out/walkin_s${strength}_${size}.nv12"
ffmpeg -v error -y -f lavfi -i "${porch}" -f lavfi -i "${texture}" \
  -filter_complex "[0:v][1:v]overlay=x='${place}':y=${y}:enable='gte(n,${from})',format=yuv420p,${noise}" \
  -frames:v "$frames" -pix_fmt nv12 -f rawvideo "$path"
echo "$path"
