#!/bin/sh
# usage: lavfi_cases.sh OUT_DIR [WIDTHxHEIGHT] [FRAMES]
set -eu

if [ $# -lt 1 ]; then
  echo "usage: $0 OUT_DIR [WIDTHxHEIGHT] [FRAMES]" >&2
  exit 2
fi
out=$1
size=${2:-176x144}
frames=${3:-8}
width=${size%x*}
height=${size#*x}
mkdir -p "$out"

# a still fractal, larger than the picture by the pan
pan_width=$((width + 3 * frames + 64))
pan_height=$((height + frames + 64))

make_case() {
  name=$1
  graph=$2
  ffmpeg -v error -y -f lavfi -i "$graph" -frames:v "$frames" -pix_fmt nv12 -f rawvideo \
    "$out/${name}_${size}.nv12"
  echo "$out/${name}_${size}.nv12"
}

# a still scene for the cases that change it
still="smptehdbars=s=${size}:r=25,format=yuv420p"

make_case lavfi_moving_figure \
  "testsrc2=s=${size}:r=25,format=yuv420p,noise=alls=8:allf=t"
make_case lavfi_pan \
  "mandelbrot=s=${pan_width}x${pan_height}:r=25:maxiter=256:start_scale=0.6:end_scale=0.6:start_x=-0.7436:start_y=0.1318,crop=${width}:${height}:x='32+3*n':y='32+n',format=yuv420p"
make_case lavfi_pan_step \
  "mandelbrot=s=${pan_width}x${pan_height}:r=25:maxiter=256:start_scale=0.6:end_scale=0.6:start_x=-0.7436:start_y=0.1318,crop=${width}:${height}:x='32+3*n':y='32+n',format=yuv420p,eq=brightness=0.3:contrast=1.2:enable='gte(n\,${frames}/2)',noise=alls=6:allf=t"
make_case lavfi_static_noise "${still},noise=alls=12:allf=t"

# a texture that moves in every MB, brighter from half way, under noise 12
make_case lavfi_texture_step \
  "color=c=gray:s=${size}:r=25,format=yuv420p,geq=lum='128+50*sin((X+3*N)/2.3)*cos((Y+N)/3.1)+30*sin((X-2*N)/9.7+Y/7.3)':cb='128+20*sin(X/11.0)':cr='128+20*cos(Y/13.0)',eq=brightness=0.25:contrast=1.3:enable='gte(n\,${frames}/2)',noise=alls=12:allf=t"

# the still scene under noise 12, and the light switching on after a third of the frames
make_case lavfi_porch_light_on \
  "${still},eq=brightness=0.3:contrast=1.2:enable='gte(n\,${frames}/3)',noise=alls=12:allf=t"
make_case lavfi_illumination_step \
  "${still},eq=brightness=0.3:contrast=1.2:enable='gte(n\,${frames}/2)',noise=alls=6:allf=t"
make_case lavfi_flare \
  "${still},geq=lum='min(255\,p(X\,Y)+300*exp(-(pow(X-W*0.6\,2)+pow(Y-H*0.4\,2))/pow(8+6*N\,2)))':cb='p(X\,Y)':cr='p(X\,Y)'"
make_case lavfi_all_zero "color=s=${size}:r=25,format=yuv420p,geq=lum=0:cb=0:cr=0"
make_case lavfi_saturated "color=s=${size}:r=25,format=yuv420p,geq=lum=255:cb=255:cr=255"
