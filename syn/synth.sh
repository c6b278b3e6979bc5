#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
rtl_root=${BGL_RTL_ROOT:-$root}
build=$root/build/synth
period=2500
units=(
  bgl_rs_decoder bgl_deinterleaver bgl_frame_sync bgl_timing_est
  bgl_interpolator bgl_carrier_rec bgl_demapper bgl_fir_rail bgl_derotator
  bgl_ingest bgl_fft256 bgl_freq_power bgl_freq_accumulator bgl_search_ctrl
  bgl_freq_search
  bgl_acq_ctrl bgl_acq_line_check bgl_offset_store bgl_div_select bgl_regs bgl_report bgl_bdm
)

# REDUCED TOPS
# the sizes at which syn/config.mk lays these units out
reduced=(
  "bgl_fir_rail SAMPLE_WIDTH=10 COEFF_WIDTH=10"
  "bgl_rs_decoder PARITY_CAPACITY=14"
  "bgl_fft256 DATA_WIDTH=11"
  "bgl_div_select BYTE_DEPTH=128"
)

# SLOW CORNER LIBRARIES
# RVT at SS, named as in the platform config.mk. Yosys and abc get plain text.
platform=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7
lib_dir=$build/lib
mkdir -p "$lib_dir"
cell_libs=()
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  plain=$lib_dir/${lib%.gz}
  if [[ ! -s $plain ]]; then
    # a private temporary name, so that two runs started together do not race
    if [[ $lib == *.gz ]]; then
      gunzip -c "$platform/lib/NLDM/$lib" >"$plain.$$"
    else
      cp "$platform/lib/NLDM/$lib" "$plain.$$"
    fi
    mv -f "$plain.$$" "$plain"
  fi
  cell_libs+=("$plain")
done
export BGL_CELL_LIBS="${cell_libs[*]}"
export BGL_SEQ_LIB=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export BGL_MACRO_LIBS="$platform/lib/NLDM/fakeram7_2048x39.lib $platform/lib/NLDM/fakeregfile_128x64.lib"
export BGL_SDC=$root/syn/constraints.sdc
export BGL_PERIOD=$period

# SOURCES
expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    if [[ -z $line ]]; then
      continue
    elif [[ $line == "-f "* ]]; then
      expand "$rtl_root/rtl/${line#-f }"
    else
      echo "$rtl_root/$line"
    fi
  done <"$1"
}

synth_one() {
  local top=$1
  shift
  local name=$top
  local param
  for param in "$@"; do
    name+="_$param"
  done
  export BGL_TOP=$top
  export BGL_PARAMS="$*"
  export BGL_OUT=$build/$name
  rm -rf "$BGL_OUT"
  mkdir -p "$BGL_OUT"
  export BGL_SOURCES=$BGL_OUT/sources.txt
  expand "$rtl_root/rtl/bdm.f" >"$BGL_SOURCES" || return 1

  echo "synth: $name"
  local start=$SECONDS
  if ! yosys -q -l "$BGL_OUT/synth.log" -c "$root/syn/synth.tcl" >/dev/null 2>&1; then
    tail -n 20 "$BGL_OUT/synth.log"
    return 1
  fi
  if ! sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$BGL_OUT/sta.log" 2>&1; then
    tail -n 20 "$BGL_OUT/sta.log"
    return 1
  fi
  echo "seconds $((SECONDS - start))" >>"$BGL_OUT/summary.txt"

  # a latch, a loop, a memory over 4096 bits or negative slack fails the top
  local latches memories problems slack
  latches=$(awk '$1 == "latches" {print $2}' "$BGL_OUT/inference.rpt")
  memories=$(awk '$1 == "large_memories" {print $2}' "$BGL_OUT/inference.rpt")
  problems=$(awk '/Found and reported/ {print $4}' "$BGL_OUT/check.rpt")
  slack=$(awk '$1 == "slack" {print $2}' "$BGL_OUT/summary.txt")
  grep -E "Chip area|cells$" "$BGL_OUT/stat.rpt" | tail -n 2
  echo "  worst slack $slack ps, latches $latches, memories over 4096 bits $memories, check problems $problems"
  [[ $latches == 0 && $memories == 0 && $problems == 0 && -n $slack && ${slack:0:1} != "-" ]]
}

status=0
if [[ $# -gt 0 ]]; then
  synth_one "$@" || status=1
else
  for top in "${units[@]}"; do
    synth_one "$top" || status=1
  done
  for top in "${reduced[@]}"; do
    # shellcheck disable=SC2086
    synth_one $top || status=1
  done
  synth_one bgl_bdm NUM_PATHS=2 || status=1
fi
exit $status
