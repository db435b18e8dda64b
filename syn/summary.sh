#!/usr/bin/env bash
set -euo pipefail

work_home=$1
shift
status=0

printf '%-18s %8s %10s %6s %8s %8s %8s %6s %7s %7s\n' \
  unit cells 'area um2' macros 'wns ps' 'r2r ps' 'tns ps' fails 'flow s' 'peak MB'

for unit in "$@"; do
  reports=$work_home/reports/asap7/crs_rsfec/$unit
  logs=$work_home/logs/asap7/crs_rsfec/$unit
  if [[ ! -f $reports/synth_summary.txt ]]; then
    printf '%-18s %8s\n' "$unit" failed
    status=1
    continue
  fi

  # a linked design counts the netlists below it too
  if [[ -f $reports/block_stat.txt ]]; then
    read -r _ cells _ area _ macros < "$reports/block_stat.txt"
    steps=(1_1_yosys_canonicalize 1_2_yosys 1_3_sta)
  else
    read -r cells area macros < <(awk '
      / cells$/ { cells = $1 }
      /fakeram7_256x256$/ { macros += $1 }
      /Chip area for module/ { area = $NF }
      END { print cells, area, macros + 0 }' "$reports/synth_stat.txt")
    steps=(1_1_yosys_canonicalize 1_2_yosys 1_synth)
  fi
  read -r _ wns _ tns _ fails _ reg2reg _ < "$reports/synth_summary.txt"
  logs_of_steps=()
  for step in "${steps[@]}"; do
    logs_of_steps+=("$logs/$step.log")
  done
  for figure in "$cells" "$area" "$macros" "$wns" "$reg2reg" "$tns" "$fails"; do
    [[ $figure =~ ^-?[0-9.]+$ ]] || { echo "$unit: unparsed figure '$figure'" >&2; exit 1; }
  done

  # elapsed time and peak memory that the flow's time wrapper logs
  read -r seconds peak < <(awk '
    match($0, /Elapsed time: [0-9:.]+/) {
      n = split(substr($0, RSTART + 14, RLENGTH - 14), part, ":")
      seconds += (n == 3) ? part[1] * 3600 + part[2] * 60 + part[3] : part[1] * 60 + part[2]
    }
    match($0, /Peak memory: [0-9]+/) {
      kb = substr($0, RSTART + 13, RLENGTH - 13) + 0
      if (kb > peak) peak = kb
    }
    END { printf "%d %d\n", seconds, peak / 1024 }' \
    "${logs_of_steps[@]}")

  printf '%-18s %8s %10.1f %6s %8s %8s %8s %6s %7s %7s\n' \
    "$unit" "$cells" "$area" "$macros" "$wns" "$reg2reg" "$tns" "$fails" "$seconds" "$peak"

  # negative slack or a failing endpoint fails the run
  if [[ $wns == -* ]] || ((fails > 0)); then
    printf '%-18s failed: wns %s ps, %s failing endpoints\n' "$unit" "$wns" "$fails"
    status=1
  fi
done

exit $status
