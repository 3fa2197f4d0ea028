#!/usr/bin/env bash
# prove a routed netlist equal to its RTL, with the RAM macros compared at their pins
set -euo pipefail

if [ $# -lt 7 ]; then
  echo "usage: equiv.sh TOP FILELIST NETLIST STAGES OUT_DIR 'MACROS' LIB..." >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
out_dir=$5
read -r -a macros <<< "$6"
shift 6

mkdir -p "$out_dir/in/lib"

# libraries unpacked below the working folder
libraries=()
for library in "$@"; do
  name=$(basename "$library" .gz)
  if [[ $library == *.gz ]]; then
    gunzip -c "$library" > "$out_dir/in/lib/$name"
  else
    cp "$library" "$out_dir/in/lib/$name"
  fi
  libraries+=("in/lib/$name")
done

# reference from the RTL, without the macro models
options=()
for macro in "${macros[@]}"; do
  options+=(--blackbox "$macro")
done
for library in "${libraries[@]}"; do
  options+=(--lib "$out_dir/$library")
done
mapfile -t sources < <(grep -v '/macros/' "$file_list")
gatesyn ref --top "$top" "${options[@]}" -o "$out_dir/in/ref.v" \
  --findings "$out_dir/in/findings.txt" "${sources[@]}" > "$out_dir/ref.log" 2>&1 \
  || { tail -n 20 "$out_dir/ref.log"; exit 1; }

cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"

# Both designs are compared from the end of a reset of rst_n, where a unit's
# behaviour is specified. Without the reset the checker found no relation
# between the registers of the write DMA and gave no answer.
quoted_libraries=$(printf "'%s', " "${libraries[@]}")
cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libraries%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
budget_wall_s: 3600
threads: 2
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# only exit 0 is a proof, 2 is no answer
cd "$out_dir"
eqcheck --config job.yaml > run.log 2>&1 && status=0 || status=$?
tail -n 15 run.log
exit $status
