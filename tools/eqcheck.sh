#!/usr/bin/env bash
# Proves a netlist of a top equal to its RTL: eqcheck.sh TOP NETLIST WORK FILE.f...
# NETLIST is the output of synth.sh or the routed netlist of the same synthesis,
# and the stages of synth.sh in build/synth/TOP guide the proof of either.
# With RESET_SYNC set to an instance of nks_reset_sync that clears the other
# flops of TOP, that synchronizer is proved on its own, and the rest of TOP
# with it as a box on both sides (syn/split_reset_sync.py). EQUIV_WALL_S bounds
# the wall time of each proof (1,800 s unless set), and a proof cut short
# fails.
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
liberty=$(printf "'%s', " "${libs[@]}")

# Writes the job of one proof: job FOLDER TOP HINTS
job() {
  # x and undriven findings make the reference's x a don't-care
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$1/in/findings.txt"; then
    golden_x=dont_care
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$2'"
    echo "verilog_design2_top: '$2'"
    echo "liberty_files: [${liberty%, }]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    if [[ -n $3 ]]; then
      echo "hints: ['$3']"
    fi
    echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
  } > "$1/job.yaml"
}

# Runs one proof in its folder. Only an equivalent verdict passes, whatever
# the exit status says.
prove() {
  (cd "$1" && eqcheck --config job.yaml 2>&1 | tee eqcheck.log) || true
  grep -q 'Verdict: EQUIVALENT (exit 0)' "$1/eqcheck.log" || { echo "$2: no equivalent verdict in $1/eqcheck.log"; exit 1; }
}

# The memory macros are library cells, so both sides keep them as boxes
box_args=()
if [[ -n ${RESET_SYNC:-} ]]; then
  box_args=(--blackbox nks_reset_sync)
fi
gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  "${lists[@]}"
cp -r "$synth/stages" "$work/in/stages"

if [[ -n ${RESET_SYNC:-} ]]; then
  mkdir -p "$work/sync/in"
  python3 "$root/syn/split_reset_sync.py" "$netlist" "$RESET_SYNC" nks_reset_sync "$work/in/net.v" "$work/sync/in/net.v"
  gatesyn ref --top nks_reset_sync "${lib_args[@]}" -o "$work/sync/in/ref.v" --findings "$work/sync/in/findings.txt" \
    "${lists[@]}"
  job "$work/sync" nks_reset_sync ""
  prove "$work/sync" "$top $RESET_SYNC"
else
  cp "$netlist" "$work/in/net.v"
fi

job "$work" "$top" in/stages
prove "$work" "$top"
