#!/bin/sh
# usage: porch_model.sh DRIVER OUT_DIR [JOBS [SIZE]]
set -eu

if [ $# -lt 2 ]; then
  echo "usage: $0 DRIVER OUT_DIR [JOBS [SIZE]]" >&2
  exit 2
fi
driver=$1
out=$2
jobs=${3:-2}
size=${4:-640x480}
frames=12

# the figure of the porch cases at their size, a larger one elsewhere, and at the size of the
# porch cases a small ellipse that moves 20 pixels a picture
ellipse=""
case $size in
  176x144)
    figure="2 10 24 64 96 6"
    ellipse="4 4 40 28 60 20"
    ;;
  *) figure="2 40 160 160 256 6" ;;
esac
mkdir -p "$out"

for strength in 6 12 18; do
  sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength > /dev/null
  sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength $figure > /dev/null
  [ -z "$ellipse" ] ||
    sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength $ellipse ellipse > /dev/null
done

# one line per strength and QP, the still scene and then the figure, each checked by the driver
run() {
  strength=$1
  qp=$2
  verdict=met
  "$driver" --input "$out/porch_static_s${strength}_$size.nv12" --size $size --qp "$qp" \
    --porch > "$out/static_${strength}_$qp.log" || verdict=missed
  "$driver" --input "$out/porch_figure_s${strength}_$size.nv12" --size $size --qp "$qp" \
    --figure "$(echo $figure | tr ' ' ,)" > "$out/figure_${strength}_$qp.log" || verdict=missed
  still=$(sed -n 's/^porch: //p' "$out/static_${strength}_$qp.log" | head -n 1)
  walking=$(sed -n 's/^porch: //p' "$out/figure_${strength}_$qp.log" | head -n 1)
  if [ -z "$ellipse" ]; then
    echo "noise $strength QP $qp $verdict | still: $still | figure: $walking"
    return
  fi
  small=met
  "$driver" --input "$out/porch_ellipse_s${strength}_$size.nv12" --size $size --qp "$qp" \
    --ellipse "$(echo $ellipse | tr ' ' ,)" > "$out/ellipse_${strength}_$qp.log" || small=missed
  shape=$(sed -n 's/^porch: //p' "$out/ellipse_${strength}_$qp.log" | head -n 1)
  echo "noise $strength QP $qp $verdict | still: $still | figure: $walking | ellipse $small: $shape"
}

for strength in 6 12 18; do
  for qp in $(seq 0 51); do
    echo "$strength $qp"
  done
done > "$out/runs"

running=0
while read -r strength qp; do
  run "$strength" "$qp" > "$out/result_${strength}_$qp" &
  running=$((running + 1))
  # a batch at a time, because a command substitution does not see the jobs of this shell
  if [ "$running" -ge "$jobs" ]; then
    wait
    running=0
  fi
done < "$out/runs"
wait

failed=0
small=0
while read -r strength qp; do
  line=$(cat "$out/result_${strength}_$qp")
  echo "$line"
  case $line in
    *" met | "*) ;;
    *) failed=$((failed + 1)) ;;
  esac
  case $line in
    *"ellipse missed"*) small=$((small + 1)) ;;
  esac
done < "$out/runs"
echo "porch: $(wc -l < "$out/runs") runs at $size, $failed missed a target"
if [ -n "$ellipse" ]; then
  # the ellipse's MBs at each strength and over every run, all that it touches and those with
  # 16 samples inside it
  for noise in 6 12 18 "6 12 18"; do
    for strength in $noise; do cat "$out/result_${strength}"_*; done |
      sed -n 's/.*ellipse [a-z]*: .*figure flagged [0-9.]*% (\([0-9]*\) of \([0-9]*\)), with 16 samples or more [0-9.]*% (\([0-9]*\) of \([0-9]*\)).*/\1 \2 \3 \4/p' |
      awk -v noise="$(echo $noise | sed 's/ /, /g')" '{ f += $1; t += $2; s += $3; n += $4; p = 100 * $1 / $2
        if (NR == 1 || p < low) low = p; if (NR == 1 || p > high) high = p; below += p < 95 }
        END { printf "ellipse, noise %s: %d runs, %d below 95%%, ", noise, NR, below
          printf "flagged %.1f%% of the MBs it touches (%d of %d, %.1f%% to %.1f%% a run), ",
            100 * f / t, f, t, low, high
          printf "%.1f%% of those with 16 samples or more (%d of %d)\n", 100 * s / n, s, n }'
  done
fi
[ "$failed" -eq 0 ] && [ "$small" -eq 0 ]
