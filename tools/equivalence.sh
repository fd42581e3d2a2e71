#!/usr/bin/env bash
# eqcheck of a routed unit against its RTL: equivalence.sh TOP FILE_LIST NETLIST STAGES WORK
# Run from rtl/. Only exit 0 is a pass, and 2 (no answer) fails as well.
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
platform=$FLOW_HOME/platforms/asap7
macros="fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 fakeram_256x128
  fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"
cell_libraries="asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

# Inputs
# eqcheck refuses inputs in its working folder and paths through links, so every input is
# copied one folder below a real one.
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/in/lib"
cp "$netlist" "$work/in/netlist.v"
cp -r "$stages" "$work/in/stages"
libraries=()
for library in $cell_libraries; do
  cp "$platform/lib/NLDM/$library" "$work/in/lib/"
  libraries+=("in/lib/$library")
done
blackboxes=()
for macro in $macros; do
  cp "$platform/lib/NLDM/$macro.lib" "$work/in/lib/"
  libraries+=("in/lib/$macro.lib")
  blackboxes+=(--blackbox "$macro")
done

# Reference
# The RAM macros are read from their libraries, as cells of the reference.
reference_libraries=()
for library in $cell_libraries; do
  reference_libraries+=(--lib "$work/in/lib/$library")
done
for macro in $macros; do
  reference_libraries+=(--lib "$work/in/lib/$macro.lib")
done
gatesyn ref --top "$top" "${reference_libraries[@]}" "${blackboxes[@]}" -o "$work/in/ref.v" \
  --findings "$work/findings.txt" -f "$file_list" > "$work/ref.log" 2>&1

# Job
# Values that the RTL leaves as x may take any value in the netlist (golden_x: free).
quoted=$(printf "'%s', " "${libraries[@]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 5400
threads: 4
report_json: report.json
log_file: eqcheck.log
EOF

cd "$work"
eqcheck --config job.yaml > eqcheck.out 2>&1 || status=$?
grep -h "Verdict" eqcheck.out || tail -n 20 eqcheck.out
exit "${status:-0}"
