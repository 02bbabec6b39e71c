#!/usr/bin/env bash
# Synthesis of one top at the slow corner: synth.sh TOP OUT_DIR FILE.f...
set -euo pipefail

top=$1
out=$2
shift 2

platform=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
# Macros last, since the first library sets the units
for lib in "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib; do
  libs+=(--lib "$lib")
done

lists=()
for list in "$@"; do
  lists+=(-F "$list")
done

mkdir -p "$out"
gatesyn --top "$top" "${libs[@]}" --threads 4 --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/constraints.sdc --stat "$out/cells.txt" --stages "$out/stages" \
  -o "$out/$top.v" "${lists[@]}" 2>&1 | tee "$out/synth.log"
