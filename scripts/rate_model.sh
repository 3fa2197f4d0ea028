#!/bin/sh
# usage: rate_model.sh DRIVER OUT_DIR [JOBS]
set -eu

if [ $# -lt 2 ]; then
  echo "usage: $0 DRIVER OUT_DIR [JOBS]" >&2
  exit 2
fi
driver=$1
out=$2
jobs=${3:-2}
frames=60
step=30

# the four sequences at both sizes, each with its own target in bytes
for size in 176x144 640x480; do
  python3 dv/tests/cases/gen_cases.py "$out/noise4" --size $size --frames $frames \
    --case pan_step --case illumination_step --sigma 4 > /dev/null
  python3 dv/tests/cases/gen_cases.py "$out/noise8" --size $size --frames $frames \
    --case pan_step --sigma 8 > /dev/null
  sh dv/tests/cases/lavfi_cases.sh "$out/lavfi" $size $frames > /dev/null
done
cat > "$out/runs" <<RUNS
pan_noise4 176x144 noise4/pan_step 700
pan_noise8 176x144 noise8/pan_step 1500
lavfi_pan 176x144 lavfi/lavfi_pan_step 800
porch_light 176x144 noise4/illumination_step 700
pan_noise4 640x480 noise4/pan_step 6000
pan_noise8 640x480 noise8/pan_step 16000
lavfi_pan 640x480 lavfi/lavfi_pan_step 8000
porch_light 640x480 noise4/illumination_step 6000
RUNS

# the settings of the top-level rate cases, with scene detection on and off
run() {
  name=$1
  size=$2
  file=$3
  target=$4
  scene=$5
  log="$out/${name}_${size}_$scene.log"
  verdict=met
  "$driver" --input "$out/${file}_$size.nv12" --size $size --qp 30 \
    --rc "$target,$((8 * target)),80,$scene" --qp-limits 10,45,1 --pre 0,48,0,1024 \
    --rate-check $step > "$log" || verdict=missed
  total=$(sed -n 's/^rate: [0-9]* pictures, .*, \([-+0-9.]*%\)$/\1/p' "$log")
  worst=$(sed -n "s/^rate: pictures $((step + 5)) to [0-9]*, \(.*\)$/\1/p" "$log")
  echo "$name $size target $target scene $scene $verdict | total $total | after the step: $worst"
}

index=0
for scene in 2000 0; do
  while read -r name size file target; do
    index=$((index + 1))
    run "$name" "$size" "$file" "$target" $scene > "$out/result_$index" &
    while [ "$(jobs -p | wc -l)" -ge "$jobs" ]; do sleep 0.2; done
  done < "$out/runs"
done
wait

failed=0
for k in $(seq 1 "$index"); do
  line=$(cat "$out/result_$k")
  echo "$line"
  case $line in
    *" met | "*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "rate: $index runs, $failed missed a target"
[ "$failed" -eq 0 ]
