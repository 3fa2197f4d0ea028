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

# the sequences at both sizes; the pan with IDR pictures steps at picture 40, away from them
for size in 176x144 640x480; do
  python3 dv/tests/cases/gen_cases.py "$out/noise4" --size $size --frames $frames \
    --case pan_step --case illumination_step --case illumination_off --case right_detail \
    --sigma 4 > /dev/null
  python3 dv/tests/cases/gen_cases.py "$out/noise8" --size $size --frames $frames \
    --case pan_step --sigma 8 > /dev/null
  python3 dv/tests/cases/gen_cases.py "$out/idr" --size $size --frames $frames \
    --case pan_step --sigma 4 --step-at 40 > /dev/null
  sh dv/tests/cases/lavfi_cases.sh "$out/lavfi" $size $frames > /dev/null
done
python3 dv/tests/cases/gen_cases.py "$out/walk" --size 64x32 --frames $frames \
  --case walk_through --sigma 4 --step-at 20 > /dev/null
# the detailed pan in three textures
for size in 64x32 96x48; do
  python3 dv/tests/cases/gen_cases.py "$out/detail" --size $size --frames $frames \
    --case detail_pan --sigma 4 --step-at 20 > /dev/null
  for texture in 2 3; do
    python3 dv/tests/cases/gen_cases.py "$out/detail$texture" --size $size --frames $frames \
      --case detail_pan --sigma 4 --step-at 20 --seed $texture > /dev/null
  done
done

# name, size, content, target in bytes, slice cap, picture of the step, IDR period, and the
# settings: still detection off and held to the targets, the default pre-analysis settings held
# to the targets, the default settings held only to the caps and to a step picture that leaves
# the bucket below its high mark without a skip-only picture after it, or either pre-analysis
# setting held to the 60-picture total alone; then, where given, the QP of every job, the QP
# limits and row step, and the scene threshold of the runs with scene detection on
cat > "$out/runs" <<RUNS
pan_noise4 176x144 noise4/pan_step 700 0 30 0 held
pan_noise8 176x144 noise8/pan_step 1500 0 30 0 held
lavfi_pan 176x144 lavfi/lavfi_pan_step 800 0 30 0 held
porch_light 176x144 noise4/illumination_step 700 0 30 0 held
light_off 176x144 noise4/illumination_off 700 1200 30 0 held
texture 176x144 lavfi/lavfi_texture_step 2000 1200 30 0 product
porch_light_on 176x144 lavfi/lavfi_porch_light_on 700 1200 20 0 listed
idr_pan 176x144 idr/pan_step 700 0 40 30 held
right_detail 176x144 noise4/right_detail 500 0 30 0 held
pan_noise4 640x480 noise4/pan_step 6000 0 30 0 held
pan_noise8 640x480 noise8/pan_step 16000 0 30 0 held
lavfi_pan 640x480 lavfi/lavfi_pan_step 8000 0 30 0 held
porch_light 640x480 noise4/illumination_step 6000 0 30 0 held
light_off 640x480 noise4/illumination_off 6000 4000 30 0 held
texture 640x480 lavfi/lavfi_texture_step 24000 4000 30 0 product
porch_light_on 640x480 lavfi/lavfi_porch_light_on 6000 4000 20 0 listed
idr_pan 640x480 idr/pan_step 6000 0 40 30 held
right_detail 640x480 noise4/right_detail 4500 0 30 0 held
walk_held 64x32 walk/walk_through 160 0 20 0 held_total
walk_through 64x32 walk/walk_through 160 0 20 0 total
detail_pan_qp30 64x32 detail/detail_pan 160 0 20 0 product 30 0,51,1 1024
detail_pan_qp37 64x32 detail/detail_pan 160 0 20 0 product 37 0,51,1 1024
detail_pan_qp30 96x48 detail/detail_pan 360 0 20 0 product 30 0,51,1 1024
detail_pan_qp37 96x48 detail/detail_pan 360 0 20 0 product 37 0,51,1 1024
detail_pan_cap 96x48 detail/detail_pan 360 800 20 0 product 30 0,51,1 1024
detail_pan_texture2 64x32 detail2/detail_pan 160 0 20 0 product 30 0,51,1 1024
detail_pan_texture3 64x32 detail3/detail_pan 160 0 20 0 product 30 0,51,1 1024
detail_pan_texture2 96x48 detail2/detail_pan 360 0 20 0 product 30 0,51,1 1024
detail_pan_texture3 96x48 detail3/detail_pan 360 0 20 0 product 30 0,51,1 1024
porch_light_q20 176x144 noise4/illumination_step 700 0 30 0 held 20
porch_light_q24 176x144 noise4/illumination_step 700 0 30 0 held 24
pan_noise4_q20 176x144 noise4/pan_step 700 0 30 0 held 20
RUNS

# the settings of the top-level rate cases, with scene detection on and off
run() {
  name=$1
  size=$2
  file=$3
  target=$4
  cap=$5
  step=$6
  period=$7
  kind=$8
  scene=$9
  qp=${10:-30}
  limits=${11:-10,45,1}
  [ "$scene" -eq 0 ] || scene=${12:-$scene}
  log="$out/${name}_${size}_$scene.log"
  bucket=$((8 * target))
  pre="--pre 0,48,0,1024"
  check="--rate-check $step"
  case $kind in
    held | held_total) ;;
    *) pre="" ;;
  esac
  case $kind in
    listed) check="" ;;
    *total) check="--rate-check -1" ;;
  esac
  verdict=met
  # shellcheck disable=SC2086
  "$driver" --input "$out/${file}_$size.nv12" --size $size --qp $qp --cap $cap \
    --idr-period $period --rc "$target,$bucket,80,$scene" --qp-limits $limits $pre $check \
    > "$log" || verdict=missed

  # fields of a picture line by name
  fields='$1 == "pic" { delete f; for (i = 3; i < NF; i += 2) f[$i] = $(i + 1) }'
  after="$fields \$1 == \"pic\" && \$2 >= $step"
  qps=$(awk "$after"' { printf " %d%s", f["next"], f["type"] == 2 ? "s" : "" }' "$log")

  # pictures in a row whose rows lie more than 1 QP from their plan on average, and picture
  # QPs that swing up and down by more than 1 QP in the steady part
  offsets=$(awk "$fields"' $1 == "pic" && $2 > step { v = f["offset"] + 0
    run = (v > 1 || v < -1) ? run + 1 : 0; if (run > longest) longest = run }
    END { print longest + 0 }' step="$step" "$log")
  [ "$offsets" -le 2 ] || verdict=missed
  swing=$(awk "$fields"' $1 == "pic" && $2 >= step + 5 { d = f["next"] - f["qp6"]
    if (d * last < 0 && (d > 6 || d < -6) && (last > 6 || last < -6)) n++; last = d }
    END { print n + 0 }' step="$step" "$log")
  idrs=$(awk "$fields"' $1 == "pic" && f["type"] == 0 && $2 > 0 { printf " %d: %d %d", $2, f["qp6"], f["next"] }' "$log")
  shape="offset beyond 1 QP in $offsets pictures in a row, $swing alternating QP steps"
  [ -z "$idrs" ] || shape="$shape, qp6 at IDR pictures$idrs"

  if [ "$kind" = listed ]; then
    level=$(awk "$fields"' $1 == "pic" && $2 == step { print f["bucket"] }' step="$step" "$log")
    skips=$(awk "$after"' && f["type"] == 2 { n++ } END { print n + 0 }' "$log")
    near=$(awk "$fields"' $1 == "pic" && ($2 == step || $2 == step + 1) {
      printf "%s%d bytes (%+.1f%%)", sep, f["bytes"], 100 * (f["bytes"] - target) / target; sep = ", " }' \
      step="$step" target="$target" "$log")
    [ $((100 * level)) -le $((80 * bucket)) ] && [ "$skips" -eq 0 ] || verdict=missed
    echo "$name $size target $target scene $scene $verdict | step picture and the next: $near," \
      "bucket $level of $bucket, $skips skip-only after the step | $shape | qp6 from the step:$qps"
    return
  fi
  total=$(sed -n 's/^rate: [0-9]* pictures, .*, \([-+0-9.]*%\)$/\1/p' "$log")
  worst=$(sed -n "s/^rate: pictures $((step + 5)) to [0-9]*, \(.*\)$/\1/p" "$log")
  [ -n "$worst" ] || worst="not checked"
  echo "$name $size target $target scene $scene $verdict | total $total | after the step: $worst" \
    "| $shape | qp6 from the step:$qps"
}

running=0
index=0
for scene in 2000 0; do
  while read -r name size file target cap step period kind qp limits threshold; do
    index=$((index + 1))
    run "$name" "$size" "$file" "$target" "$cap" "$step" "$period" "$kind" $scene "$qp" "$limits" \
      "$threshold" \
      > "$out/result_$index" &
    running=$((running + 1))
    # a batch at a time, because a command substitution does not see the jobs of this shell
    if [ "$running" -ge "$jobs" ]; then
      wait
      running=0
    fi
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
