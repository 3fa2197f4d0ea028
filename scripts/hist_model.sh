#!/bin/sh
# usage: hist_model.sh DRIVER OUT_DIR [JOBS]
set -eu

if [ $# -lt 2 ]; then
  echo "usage: $0 DRIVER OUT_DIR [JOBS]" >&2
  exit 2
fi
driver=$1
out=$2
jobs=${3:-2}
size=640x480
frames=30
figure="2 40 160 160 256 6"
walk="2 -120 160 160 256 24 12 4"
rate="--qp 30 --rc 2000,16000,80,2000 --qp-limits 10,51,2"
mkdir -p "$out"

# 30 pictures of the porch and of the figure for rate control, and the figure that walks in and
# stands at the door
for strength in 6 12 18; do
  sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength > /dev/null
  sh dv/tests/cases/porch_cases.sh "$out" $size $frames $strength $figure > /dev/null
  sh dv/tests/cases/walkin_cases.sh "$out" $size $strength $walk > /dev/null
done

# rate control at the preview stream's doorbell target, then the walk-in at every QP
{
  for strength in 6 12 18; do
    echo "rate $strength static --porch"
    echo "rate $strength figure --figure $(echo $figure | tr ' ' ,)"
  done
  for strength in 6 12 18; do
    for qp in $(seq 0 51); do
      echo "walk $strength $qp --walk $(echo $walk | tr ' ' ,)"
    done
  done
} > "$out/runs"

run() {
  kind=$1
  strength=$2
  what=$3
  shift 3
  verdict=met
  if [ "$kind" = rate ]; then
    log="$out/rate_${what}_$strength.log"
    "$driver" --input "$out/porch_${what}_s${strength}_$size.nv12" --size $size $rate "$@" \
      > "$log" || verdict=missed
    bytes=$(awk '$1 == "pic" && $2 >= 10 { total += $8; count++ } END { printf "%d", total / count }' "$log")
    skips=$(awk '$1 == "pic" && $4 == 2 { count++ } END { printf "%d", count }' "$log")
    qps=$(awk '$1 == "pic" && $2 > 0 { printf "%s%d", sep, $32; sep = "," }' "$log")
    echo "rate noise $strength $what $verdict | $(sed -n 's/^porch: //p' "$log" | head -n 1)" \
      "| $bytes bytes a picture from picture 10, $skips skip-only, QPs $qps"
  else
    log="$out/walk_${strength}_$what.log"
    "$driver" --input "$out/walkin_s${strength}_$size.nv12" --size $size --qp "$what" "$@" \
      > "$log" || verdict=missed
    echo "walk noise $strength QP $what $verdict | $(sed -n 's/^porch: //p' "$log" | head -n 1)" \
      "| $(sed -n 's/^walk: \([0-9]* pictures, .*\)/\1/p' "$log")"
  fi
}

running=0
index=0
while read -r kind strength what options; do
  index=$((index + 1))
  # shellcheck disable=SC2086
  run "$kind" "$strength" "$what" $options > "$out/result_$index" &
  running=$((running + 1))
  # a batch at a time, because a command substitution does not see the jobs of this shell
  if [ "$running" -ge "$jobs" ]; then
    wait
    running=0
  fi
done < "$out/runs"
wait

failed=0
for n in $(seq 1 "$index"); do
  line=$(cat "$out/result_$n")
  echo "$line"
  case $line in
    *" met | "*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "hist-model: $index runs at $size, $failed missed a target"
[ "$failed" -eq 0 ]
