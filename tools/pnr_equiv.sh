#!/usr/bin/env bash
# usage: tools/pnr_equiv.sh PNR_DIR UNIT   (from the repository root; EQUIV_WALL=SECONDS, 1800 by default)
# Proves the routed netlist of pfd_UNIT equal to its RTL from reset on, with the macros compared at
# their pins. Prints proved, differs or undecided and exits 0, 1 or 2.
set -uo pipefail

if [ $# -ne 2 ]; then
  echo "usage: tools/pnr_equiv.sh PNR_DIR UNIT" >&2
  exit 2
fi
unit=$2
top=pfd_$unit
base=$(realpath "$1/$unit")
netlist=$base/results/asap7/$top/base/6_final.v
work=$base/equiv
wall=${EQUIV_WALL:-1800}

for file in "$netlist" "$base/pnr_libs.txt" "rtl/$unit.f"; do
  [ -f "$file" ] || { echo "undecided: $file is missing"; exit 2; }
done
rm -rf "$work"
mkdir -p "$work/out"
cp "$netlist" "$work/out/net.v"

# the reference: word-level cells, macros as boxes
boxes=()
for model in $(grep -v '^\s*\(#\|//\|$\)' rtl/macros_sim.f); do
  boxes+=(--blackbox "$(basename "$model" .v)")
done
if ! gatesyn ref --top "$top" "${boxes[@]}" -o "$work/out/ref.v" --findings "$work/out/findings.txt" \
  -f rtl/macros_sim.f -f "rtl/$unit.f" >"$work/ref.log" 2>&1; then
  echo "undecided: no reference written (see $work/ref.log)"
  exit 2
fi

# the standard cells at the slow corner; the macros stay boxes
libs=$(awk '$1 == "WC" { for (i = 2; i <= NF; i++) if ($i !~ /fake/) printf "%s\x27%s\x27", (n++ ? ", " : ""), $i }' \
  "$base/pnr_libs.txt")
cat >"$work/job.yaml" <<EOF2
input_paths:
  - ['out/ref.v', 'out/ref.v.boxes']
  - ['out/net.v', 'out/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: reset
reset: {rst_n: 0}
reset_cycles: 2
golden_x: dont_care
coarse_cells: true
clock: ['clk']
budget_wall_s: $wall
report_json: 'report.json'
trace_vcd: 'difference.vcd'
EOF2

(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.log" 2>&1
status=$?
verdict=$(grep -o 'Verdict: [A-Z ]*' "$work/eqcheck.log" | tail -n 1)
case $status in
  0) echo "$unit proved: $verdict"; exit 0 ;;
  1) echo "$unit differs: $verdict"; exit 1 ;;
  *) echo "$unit undecided: eqcheck exited $status (see $work/eqcheck.log)"; exit 2 ;;
esac
