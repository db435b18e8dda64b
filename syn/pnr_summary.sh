#!/usr/bin/env bash
set -euo pipefail

# --recheck reads the timing of pnr_sta.tcl run again on a finished layout
summary_name=pnr_summary.txt
if [[ ${1:-} == --recheck ]]; then
  summary_name=pnr_recheck_summary.txt
  shift
fi

work_home=$1
shift
status=0

fail() {
  printf '%-18s failed: %s\n' "$unit" "$1"
  status=1
}

# value of a metric in a flow json, an error when it is absent
metric() {
  jq -er --arg key "$2" 'if has($key) then .[$key] else error("no \($key)") end' "$1"
}

printf '%-18s %5s %7s %7s %5s %6s %6s %6s %6s %5s %4s %6s %5s %5s\n' \
  unit beat 'synth' cells util 'WC su' 'WC ho' 'BC su' 'BC ho' fails drc routed min 'GB'

for unit in "$@"; do
  run=${unit}_pnr
  reports=$work_home/reports/asap7/crs_rsfec/$run
  logs=$work_home/logs/asap7/crs_rsfec/$run
  summary=$reports/$summary_name
  if [[ ! -s $summary ]]; then
    fail "no $summary"
    continue
  fi

  # slack per corner and check, each exactly once
  declare -A ws=() tns=() count=()
  routed= params= bad=
  while read -r line; do
    if [[ $line =~ ^(WC|BC)\ (setup|hold)\ ws\ (-?[0-9]+)\ tns\ (-?[0-9]+)\ fails\ ([0-9]+)$ ]]; then
      key=${BASH_REMATCH[1]}_${BASH_REMATCH[2]}
      [[ -z ${ws[$key]:-} ]] || bad="$key twice"
      ws[$key]=${BASH_REMATCH[3]}
      tns[$key]=${BASH_REMATCH[4]}
      count[$key]=${BASH_REMATCH[5]}
    elif [[ $line =~ ^routed\ ([01])$ ]]; then
      routed=${BASH_REMATCH[1]}
    elif [[ $line =~ ^params\ ?(.*)$ ]]; then
      params=${BASH_REMATCH[1]}
    else
      bad="unparsed line '$line'"
    fi
  done < "$summary"
  for key in WC_setup WC_hold BC_setup BC_hold; do
    [[ -n ${ws[$key]:-} ]] || bad="no $key"
  done
  [[ -n $routed ]] || bad="no routing line"
  if [[ -n $bad ]]; then
    fail "$bad in $summary"
    continue
  fi

  # cells, routing and run time from the flow's own files
  synth_cells=$(awk '/ cells$/ { cells = $1 } END { if (cells == "") exit 1; print cells }' \
    "$reports/synth_stat.txt") || { fail "no cell count in synth_stat.txt"; continue; }
  cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell) &&
    util=$(metric "$logs/6_report.json" finish__design__instance__utilization) &&
    drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors) ||
    { fail "metric missing from $logs"; continue; }
  read -r seconds peak < <(awk '
    match($0, /Elapsed time: [0-9:.]+/) {
      n = split(substr($0, RSTART + 14, RLENGTH - 14), part, ":")
      seconds += (n == 3) ? part[1] * 3600 + part[2] * 60 + part[3] : part[1] * 60 + part[2]
      runs++
    }
    match($0, /Peak memory: [0-9]+/) {
      kb = substr($0, RSTART + 13, RLENGTH - 13) + 0
      if (kb > peak) peak = kb
    }
    END { if (runs == 0) exit 1; printf "%d %.1f\n", seconds, peak / 1048576 }' "$logs"/[1-6]_*.log) ||
    { fail "no run times in $logs"; continue; }

  beat=$(awk '{ for (i = 1; i < NF; i++) if ($i == "BEAT_SYMS") print $(i + 1) }' <<< "$params")
  fails=$((count[WC_setup] + count[WC_hold] + count[BC_setup] + count[BC_hold]))
  printf '%-18s %5s %7s %7s %5.2f %6s %6s %6s %6s %5s %4s %6s %5d %5s\n' \
    "$unit" "${beat:--}" "$synth_cells" "$cells" "$util" "${ws[WC_setup]}" "${ws[WC_hold]}" \
    "${ws[BC_setup]}" "${ws[BC_hold]}" "$fails" "$drc" "$routed" $((seconds / 60)) "$peak"
  for key in WC_setup WC_hold BC_setup BC_hold; do
    ((ws[$key] >= 0)) || status=1
  done
  if ((fails > 0 || drc > 0 || routed != 1)); then
    status=1
  fi
done

exit $status
