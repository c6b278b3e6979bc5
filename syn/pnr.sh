#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}
cores=${NUM_CORES:-$(nproc)}
units=(
  bgl_acq_ctrl bgl_deinterleaver bgl_search_ctrl bgl_regs bgl_report
  bgl_derotator bgl_demapper bgl_timing_est bgl_freq_power bgl_offset_store
  bgl_interpolator bgl_frame_sync bgl_carrier_rec bgl_freq_accumulator
  bgl_ingest bgl_div_select bgl_fft256 bgl_fir_rail bgl_rs_decoder bgl_acq_line_check
)
if [[ $# -gt 0 ]]; then
  units=("$@")
fi

# Yosys's abc hangs on a long TMPDIR.
export TMPDIR=/tmp

status=0
for unit in "${units[@]}"; do
  work=$root/build/pnr/$unit
  rm -rf "$work"
  mkdir -p "$work"
  echo "pnr: $unit"
  start=$SECONDS
  if ! make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" \
    WORK_HOME="$work" NUM_CORES="$cores" finish >"$work/flow.log" 2>&1; then
    tail -n 20 "$work/flow.log"
    status=1
  fi
  echo "  $((SECONDS - start)) s"
done

python3 "$root/syn/pnr_report.py" "${units[@]/#/$root/build/pnr/}" || status=1
exit $status
