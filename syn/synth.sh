#!/usr/bin/env bash
# synthesize and time each unit: syn/synth.sh [unit ...]
# BUILD (large or small), JOBS (parallel syntheses), SYNTH_TIMEOUT (seconds), JOB_MEMORY_GB
# and RETIME=1 (time the netlists already synthesized, after an SDC change) may be set
set -uo pipefail
cd "$(dirname "$0")/.."

export BUILD=${BUILD:-large}
export SYNTH_TIMEOUT=${SYNTH_TIMEOUT:-3600}
export JOB_MEMORY_GB=${JOB_MEMORY_GB:-5}
export RETIME=${RETIME:-0}
export OUT=build/synth
export TMPDIR=/tmp
jobs=${JOBS:-2}

: "${FLOW_HOME:?FLOW_HOME is not set}"
command -v yosys >/dev/null || { echo "synth: yosys not found"; exit 1; }
command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }

if (($# > 0)); then
  units=("$@")
else
  # longest first, so the two jobs finish close together
  units=(zk_demod zk_pilot zk_chest zk_sync zk_rs zk_tdi zk_vit zk_fft zk_tmcc zk_demap zk_regs zk_fdi zk_ts)
fi

mkdir -p "$OUT/logs" "$OUT/reports"

run_unit() {
  local unit=$1
  local name=${unit}_${BUILD}
  local work=$OUT/$name
  local report=$OUT/reports/$name
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
    UNIT="$unit" BUILD="$BUILD" WORK_HOME="$PWD/$work" NUM_CORES=2)

  local start=$SECONDS
  if [[ $RETIME == 1 ]]; then
    rm -f "$report".summary "$report".*.rpt "$report".groups
    echo "time $name"
  else
    rm -rf "$work" "$report".*
    echo "synth $name"
    # each job is held to JOB_MEMORY_GB so that two of them stay under 10 GB
    if ! (ulimit -v $((JOB_MEMORY_GB * 1048576)); timeout "$SYNTH_TIMEOUT" "${flow[@]}" synth) \
      >"$OUT/logs/$name.synth.log" 2>&1; then
      echo "synthesis failed, see $OUT/logs/$name.synth.log" >"$report.error"
      echo "synth $name failed"
      return 0
    fi
    echo "$((SECONDS - start))" >"$report.seconds"
  fi

  local results=$work/results/asap7/$name/base
  cp "$work/reports/asap7/$name/base/synth_stat.txt" "$report.stat"
  local libs
  libs=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  if ! TOP=$unit NETLIST=$results/1_2_yosys.v SDC=$PWD/syn/constraints.sdc LIBS="$libs" OUT=$report \
    timeout "$SYNTH_TIMEOUT" sta -no_init -no_splash -exit syn/sta.tcl >"$OUT/logs/$name.sta.log" 2>&1 ||
    [[ ! -s $report.summary ]]; then
    echo "timing failed, see $OUT/logs/$name.sta.log" >"$report.error"
    echo "sta $name failed"
    return 0
  fi
  echo "done $name in $((SECONDS - start)) s"
}
export -f run_unit

printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'run_unit {}'

python3 syn/summary.py --build "$BUILD" "${units[@]}"
