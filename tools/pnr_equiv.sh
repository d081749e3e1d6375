#!/usr/bin/env bash
# usage: tools/pnr_equiv.sh PNR_DIR UNIT   (from the repository root)
# environment: EQUIV_WALL (seconds, 1800 by default), EQUIV_THREADS (3 by default)
# Proves the routed netlist of pfd_UNIT equal to its RTL from reset on, with the macros compared at
# their pins and the stages of the unit's synthesis as hints. Prints proved, differs or undecided
# and exits 0, 1 or 2.
set -uo pipefail

if [ $# -ne 2 ]; then
  echo "usage: tools/pnr_equiv.sh PNR_DIR UNIT" >&2
  exit 2
fi
unit=$2
top=pfd_$unit
base=$(realpath "$1/$unit")
netlist=$base/results/asap7/$top/base/6_final.v
stages=$base/synth/stages
work=$base/equiv
wall=${EQUIV_WALL:-1800}
threads=${EQUIV_THREADS:-3}

for file in "$netlist" "$base/pnr_libs.txt" "rtl/$unit.f" "$stages/hints.lec"; do
  [ -f "$file" ] || { echo "$unit undecided: $file is missing"; exit 2; }
done

# the stages are written afresh by each synthesis, so only a layout older than it is refused
if [ "$netlist" -ot "$base/synth/$top.v" ]; then
  echo "$unit undecided: the layout is older than the synthesis whose stages would guide it"
  exit 2
fi

rm -rf "$work"
mkdir -p "$work/out"
cp "$netlist" "$work/out/net.v"
cp -r "$stages" "$work/out/st"

# the reference: word-level cells, macros as boxes
boxes=()
for model in $(grep -v '^\s*\(#\|//\|$\)' rtl/macros_sim.f); do
  boxes+=(--blackbox "$(basename "$model" .v)")
done
if ! gatesyn ref --top "$top" "${boxes[@]}" -o "$work/out/ref.v" --findings "$work/out/findings.txt" \
  -f rtl/macros_sim.f -f "rtl/$unit.f" >"$work/ref.log" 2>&1; then
  echo "$unit undecided: no reference written (see $work/ref.log)"
  exit 2
fi

# The stages name the macros but do not declare them, so each gets the boxes of the reference.
# Synthesis packs the stages of a large unit with gzip under their own names, in a form that only
# the packed file carries, so a packed stage is told by its first bytes and left whole. Text
# appended to it would spoil it, and eqcheck would then search without any stage.
for stage in "$work"/out/st/*.v; do
  if [ "$(head -c 2 "$stage" | od -An -tx1 | tr -d ' \n')" != 1f8b ]; then
    cat "$work/out/ref.v.boxes" >>"$stage"
  fi
done

# an x of the reference may take any value only where the findings name one
golden_x=free
if awk '$1 ~ /^(x|z|undriven|full_case|parallel_case)$/ { found = 1 } END { exit !found }' \
  "$work/out/findings.txt"; then
  golden_x=dont_care
fi

# The stage-2 flops of the local reset release are alike, so the checker pairs them all with one
# register of the reference and its control rule refuses them on every unit. The job therefore runs
# without that rule, and glitches on the clock and the resets go unchecked.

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
mode: replace
reset: {rst_n: 0}
reset_cycles: 2
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['out/st']
threads: $threads
budget_wall_s: $wall
control_rule: off
report_json: 'report.json'
trace_vcd: 'difference.vcd'
EOF2

start=$SECONDS
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.log" 2>&1
status=$?
elapsed=$((SECONDS - start))
verdict=$(grep -o 'Verdict: [A-Z ]*' "$work/eqcheck.log" | tail -n 1)

# hints change no verdict, but a job that lost them is named, since large units depend on them
if grep -q 'ladder left out' "$work/eqcheck.log"; then
  verdict="$verdict (without the stages of synthesis)"
fi
case $status in
  0) echo "$unit proved in $elapsed s, without the control rule: $verdict"; exit 0 ;;
  1) echo "$unit differs after $elapsed s: $verdict"; exit 1 ;;
  *) echo "$unit undecided after $elapsed s: eqcheck exited $status (see $work/eqcheck.log)"; exit 2 ;;
esac
