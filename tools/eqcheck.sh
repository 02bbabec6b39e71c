#!/usr/bin/env bash
# Proves a netlist of a top equal to its RTL: eqcheck.sh TOP NETLIST WORK FILE.f...
# NETLIST is the output of synth.sh or the routed netlist of the same synthesis,
# and the stages of synth.sh in build/synth/TOP guide the proof of either.
set -euo pipefail

top=$1
netlist=$2
work=$3
shift 3
root=$(pwd -P)
synth=$root/build/synth/$top
lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/lib/NLDM

test -f "$netlist" || { echo "no netlist $netlist"; exit 1; }
test -d "$synth/stages" || { echo "no synthesis stages in $synth, run make synth TOP=$top first"; exit 1; }

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for lib in "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib; do
  libs+=("$lib")
done

lists=()
for list in "$@"; do
  lists+=(-F "$list")
done

rm -rf "$work"
mkdir -p "$work/in"
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
# The memory macros are library cells, so both sides keep them as boxes
gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" "${lists[@]}"
cp "$netlist" "$work/in/net.v"
cp -r "$synth/stages" "$work/in/stages"

# x and undriven findings make the reference's x a don't-care
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

liberty=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liberty%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1800
JOB

# Only an equivalent verdict passes, whatever the exit status says
cd "$work"
eqcheck --config job.yaml 2>&1 | tee eqcheck.log
grep -q 'Verdict: EQUIVALENT (exit 0)' eqcheck.log || { echo "$top: no equivalent verdict in $work/eqcheck.log"; exit 1; }
