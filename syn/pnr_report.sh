#!/usr/bin/env bash
# usage: syn/pnr_report.sh PNR_DIR UNIT...   (from the repository root)
# Prints cells, macros, area, setup and hold slack at each corner, unrouted nets, ports without both
# delays, constraint warnings and router DRC count of each laid-out unit, and fails on a missing
# report, an unparsed value, or a unit that misses.
set -uo pipefail

dir=$1
shift
check_script=$(dirname "$0")/pnr_check.tcl
constraints=$(dirname "$0")/unit.sdc
status=0

json_value() {
  python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))[sys.argv[2]])' "$1" "$2" 2>/dev/null
}

number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

max() {
  echo $(($1 > $2 ? $1 : $2))
}

format='%-5s %8s %6s %10s %10s %12s %9s %10s %12s %9s %8s %9s %8s %5s %s\n'
printf "$format" unit cells macros area_um2 wc_setup wc_setup_tns wc_hold bc_setup bc_setup_tns bc_hold \
  unrouted undelayed warnings drc result
for unit in "$@"; do
  base=$dir/$unit
  logs=$base/logs/asap7/pfd_$unit/base
  results=$base/results/asap7/pfd_$unit/base
  missing=""
  for file in "$logs/6_report.json" "$logs/5_2_route.json" "$results/6_final.def" \
    "$results/6_final.spef" "$base/pnr_libs.txt"; do
    [ -f "$file" ] || missing="$missing $file"
  done
  if [ -n "$missing" ]; then
    echo "$unit: missing$missing"
    status=1
    continue
  fi
  if [ "$results/6_final.def" -ot "$base/synth/pfd_$unit.v" ]; then
    echo "$unit: the layout is older than the synthesis of the unit"
    status=1
    continue
  fi

  cells=$(json_value "$logs/6_report.json" finish__design__instance__count__stdcell)
  macros=$(json_value "$logs/6_report.json" finish__design__instance__count__macros)
  cell_area=$(json_value "$logs/6_report.json" finish__design__instance__area__stdcell)
  macro_area=$(json_value "$logs/6_report.json" finish__design__instance__area__macros)
  drc=$(json_value "$logs/5_2_route.json" detailedroute__route__drc_errors)

  # both corners time the routed layout against the unit constraints as written
  declare -A check=()
  for corner in WC BC; do
    libs=$(awk -v c="$corner" '$1 == c { $1 = ""; print }' "$base/pnr_libs.txt")
    lefs=$(awk '$1 == "LEFS" { $1 = ""; print }' "$base/pnr_libs.txt")
    # the routed pfd_slv took 21 minutes a corner beside other layouts
    out=$(CHECK_LEFS="$lefs" CHECK_LIBS="$libs" CHECK_DEF=$results/6_final.def \
      CHECK_SDC=$constraints CHECK_SPEF=$results/6_final.spef \
      timeout 5400 openroad -no_init -exit "$check_script" 2>&1 | tee "$base/check_$corner.log" | grep '^check ')
    for field in setup_wns setup_tns hold_wns unrouted undelayed_ports setup_warnings; do
      check[$corner.$field]=$(awk -v f="$field" '$2 == f { print $3 }' <<<"$out")
    done
  done

  counts=("${check[WC.unrouted]}" "${check[BC.unrouted]}" "${check[WC.undelayed_ports]}" \
    "${check[BC.undelayed_ports]}" "${check[WC.setup_warnings]}" "${check[BC.setup_warnings]}")
  values=("$cells" "$macros" "$cell_area" "$macro_area" "$drc" "${counts[@]}" \
    "${check[WC.setup_wns]}" "${check[WC.setup_tns]}" "${check[WC.hold_wns]}" \
    "${check[BC.setup_wns]}" "${check[BC.setup_tns]}" "${check[BC.hold_wns]}")
  parsed=1
  for value in "${values[@]}"; do
    number "$value" || parsed=0
  done
  if [ "$parsed" -eq 0 ]; then
    echo "$unit: a report value could not be read (${values[*]})"
    status=1
    continue
  fi

  # a slack that rounds to -0.00 is still negative
  result=met
  for value in "${check[WC.setup_wns]}" "${check[WC.hold_wns]}" "${check[BC.setup_wns]}" "${check[BC.hold_wns]}"; do
    [[ $value == -* ]] && result=missed
  done
  for value in "$drc" "${counts[@]}"; do
    [ "$value" -eq 0 ] || result=missed
  done
  [ "$result" = met ] || status=1
  area=$(awk -v a="$cell_area" -v b="$macro_area" 'BEGIN { printf "%.0f", a + b }')
  printf "$format" "$unit" "$cells" "$macros" "$area" \
    "${check[WC.setup_wns]}" "${check[WC.setup_tns]}" "${check[WC.hold_wns]}" \
    "${check[BC.setup_wns]}" "${check[BC.setup_tns]}" "${check[BC.hold_wns]}" \
    "$(max "${check[WC.unrouted]}" "${check[BC.unrouted]}")" \
    "$(max "${check[WC.undelayed_ports]}" "${check[BC.undelayed_ports]}")" \
    "$(max "${check[WC.setup_warnings]}" "${check[BC.setup_warnings]}")" "$drc" "$result"
done
exit $status
