#!/bin/sh
# $1 top, $2 findings of the reference, $3 stages of synthesis, the rest Liberty files
set -e
top=$1
findings=$2
stages=$3
shift 3

# an x, undriven net or unchecked case in the rtl is a value the netlist may choose
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$findings"; then
  golden_x=dont_care
else
  golden_x=free
fi

libs=$(for lib in "$@"; do printf "'%s', " "$lib"; done | sed 's/, $//')

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['$stages']
budget_wall_s: 3600
threads: 2
report_json: 'report.json'
log_file: 'equiv.log'
JOB
