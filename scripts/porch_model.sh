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

# the figure of the porch cases at their size, a larger one elsewhere
case $size in
  176x144) figure="2 10 24 64 96 6" ;;
  *) figure="2 40 160 160 256 6" ;;
esac
mkdir -p "$out"

for strength in 6 12 18; do
  sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength > /dev/null
  sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength $figure > /dev/null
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
  echo "noise $strength QP $qp $verdict | still: $still | figure: $walking"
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
while read -r strength qp; do
  line=$(cat "$out/result_${strength}_$qp")
  echo "$line"
  case $line in
    *" met | "*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$out/runs"
echo "porch: $(wc -l < "$out/runs") runs at $size, $failed missed a target"
[ "$failed" -eq 0 ]
