#!/usr/bin/env bash
# usage: syn/pnr/table.sh <build folder> <unit> ..., run from the repository root
set -euo pipefail

build=$1
shift
status=0
number='^-?[0-9]+(\.[0-9]+)?$'

printf '| unit | cells | area (um^2) | utilization | WC setup | WC hold | BC setup | BC hold | unrouted nets | DRC | runtime | peak memory |\n'
printf '|---|---|---|---|---|---|---|---|---|---|---|---|\n'

for unit in "$@"; do
  work=$build/$unit
  results=$work/results/asap7/$unit/base
  log=$work/logs/asap7/$unit/base/5_2_route.log
  missing=""
  for file in "$results/6_final.odb" "$results/6_final.spef" "$log" "$work/time.txt"; do
    [ -f "$file" ] || missing="$missing $file"
  done
  if [ -n "$missing" ]; then
    echo "pnr-table: $unit: missing$missing" >&2
    status=1
    continue
  fi

  if ! out=$(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$PWD/syn/pnr/config.mk" PROJECT_ROOT="$PWD" PNR_UNIT="$unit" \
    RUN_SCRIPT="$PWD/syn/pnr/report.tcl" run 2>&1); then
    echo "pnr-table: $unit: report failed: $(grep -m 1 -E 'Error|ERROR' <<< "$out" || tail -n 1 <<< "$out")" >&2
    status=1
    continue
  fi
  row=$(sed -n 's/^pnr-row: //p' <<< "$out")
  drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$log" | tail -n 1)
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$work/time.txt")
  memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$work/time.txt")

  # name cells area utilization wc_setup wc_hold bc_setup bc_hold unrouted worst
  read -r -a field <<< "$row"
  if [ "${#field[@]}" -ne 10 ] || [ "${field[0]}" != "$unit" ] || ! [[ $drc =~ ^[0-9]+$ ]] ||
    ! [[ $wall =~ ^[0-9]+(:[0-9]{2}){1,2}(\.[0-9]+)?$ ]] || ! [[ $memory =~ ^[0-9]+$ ]] ||
    ! [[ ${field[8]} =~ ^[0-9]+$ ]] || ! [[ ${field[9]} =~ $number ]]; then
    echo "pnr-table: $unit: unparsed report (row '$row', drc '$drc', time '$wall', memory '$memory')" >&2
    status=1
    continue
  fi
  printf '| %s | %s | %s | %s %% | %s | %s | %s | %s | %s | %s | %s | %s GB |\n' "${field[@]:0:9}" \
    "$drc" "$wall" "$(awk -v kb="$memory" 'BEGIN { printf "%.1f", kb / 1048576 }')"

  # every net routed, no router violation and no negative slack at either corner
  if [ "${field[8]}" != 0 ] || [ "$drc" != 0 ] ||
    awk -v worst="${field[9]}" 'BEGIN { exit !(worst < 0) }'; then
    echo "pnr-table: $unit: fails sign-off" >&2
    status=1
  fi
done

exit $status
