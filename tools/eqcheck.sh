#!/usr/bin/env bash
# Equivalence of one netlist with its RTL:
# eqcheck.sh TOP WORK_DIR NETLIST STAGES FILE_LIST [PARAMETERS]
# PARAMETERS, pairs of name and value in one word, are set on TOP as they were
# for synthesis.
# The RAM wrappers are read on their macros, which both sides keep as boxes.
# Only exit 0 of the checker passes; no answer is a failure. EQ_BUDGET_S sets
# the checker's wall-clock budget in seconds, and a proof that runs out of it
# ends with no answer. EQ_RESET names the active-low reset port: both designs
# are then compared from one cycle of reset on, not from any power-up state.
set -uo pipefail

top=$1
work=$2
netlist=$3
stages=$4
file_list=$5
parameters=${6:-}
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM
budget_s=${EQ_BUDGET_S:-1800}
reset_port=${EQ_RESET:-}

libs=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs="$libs $lib_dir/asap7sc7p5t_$group"
done
for macro in fakeram_256x128 fakeram_256x64 fakeram7_256x256 fakeram7_64x256 \
  fakeregfile_64x64 fakeregfile_128x64; do
  libs="$libs $lib_dir/$macro.lib"
done

for input in "$netlist" "$stages" "$file_list"; do
  if [ ! -e "$input" ]; then
    echo "eqcheck: $top: $input is missing"
    exit 1
  fi
done

# Lay out the inputs one folder below the real working folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$(realpath "$netlist")" "$work/in/net.v"
cp -r "$(realpath "$stages")" "$work/in/st"

# Write the reference with the same reading as synthesis
lib_words=""
for lib in $libs; do
  lib_words="$lib_words --lib $lib"
done
read -ra pairs <<<"$parameters"
if [ $((${#pairs[@]} % 2)) -ne 0 ]; then
  echo "eqcheck: $top: parameters '$parameters' are not pairs of name and value"
  exit 1
fi
parameter_words=""
for ((i = 0; i < ${#pairs[@]}; i += 2)); do
  parameter_words="$parameter_words -G ${pairs[i]}=${pairs[i + 1]}"
done
echo "eqcheck: $top: writing the reference${parameters:+ with $parameters}"
# shellcheck disable=SC2086
if ! gatesyn ref --top "$top" $lib_words $parameter_words -D PNP_ASAP7_MACROS --ignore-assertions \
  -f "$file_list" -o "$work/in/ref.v" --findings "$work/in/ref.found" >"$work/ref.log" 2>&1; then
  echo "eqcheck: $top: the reference could not be written, see $work/ref.log"
  exit 1
fi
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.found"; then
  golden_x=dont_care
fi

lib_list=$(for lib in $libs; do printf "'%s', " "$lib"; done)
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/st']
budget_wall_s: $budget_s
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
if [ -n "$reset_port" ]; then
  printf "reset: {%s: 0}\nreset_cycles: 1\n" "$reset_port" >>"$work/job.yaml"
fi

echo "eqcheck: $top: proving the netlist against the RTL (golden_x $golden_x${reset_port:+, from a reset on $reset_port})"
(cd "$work" && eqcheck --config job.yaml >"$work/run.log" 2>&1)
status=$?
tail -n 3 "$work/run.log"
if [ "$status" -ne 0 ]; then
  echo "eqcheck: $top: not proved (exit $status), see $work/run.log"
  exit 1
fi
echo "eqcheck: $top: equivalent"
