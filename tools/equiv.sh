#!/usr/bin/env bash
# usage: tools/equiv.sh GOLDEN_TREE CANDIDATE_TREE TOP WORK_DIR   (EQUIV_WALL=SECONDS, 1800 by default)
# Proves that TOP, read from rtl/pfd.f in CANDIDATE_TREE, acts as TOP in GOLDEN_TREE from reset on,
# with the macros compared at their pins. Prints proved, differs or undecided and exits 0, 1 or 2.
set -uo pipefail

if [ $# -ne 4 ]; then
  echo "usage: tools/equiv.sh GOLDEN_TREE CANDIDATE_TREE TOP WORK_DIR" >&2
  exit 2
fi
golden_tree=$(realpath "$1")
candidate_tree=$(realpath "$2")
top=$3
work=$(realpath -m "$4")
filelist=rtl/pfd.f
wall=${EQUIV_WALL:-1800}

for tool in gatesyn yosys eqcheck; do
  command -v $tool >/dev/null 2>&1 || { echo "undecided: $tool is not installed"; exit 2; }
done

rm -rf "$work"
mkdir -p "$work/golden" "$work/candidate"

# the reference of each side: word-level cells, macros as boxes
reference() {
  local tree=$1 out=$2 boxes=()
  for model in $(grep -v '^\s*\(#\|//\|$\)' "$tree/rtl/macros_sim.f"); do
    boxes+=(--blackbox "$(basename "$model" .v)")
  done
  (cd "$tree" && gatesyn ref --top "$top" "${boxes[@]}" -o "$out/ref.v" --findings "$out/findings.txt" \
    -f rtl/macros_sim.f -f "$filelist") >"$out/ref.log" 2>&1
}

if ! reference "$golden_tree" "$work/golden" || ! reference "$candidate_tree" "$work/candidate"; then
  echo "undecided: no reference written (see $work/*/ref.log)"
  exit 2
fi

# a candidate may hold only gate cells: lower it, and give its x values the value 0, which the golden's
# x values (cases that no input reaches) then must allow
if ! yosys -q -p "read_verilog -icells $work/candidate/ref.v; hierarchy -top $top; proc; memory_map; \
    techmap; setundef -zero; opt_clean; write_verilog -noattr -noexpr $work/candidate/net.v" \
    >"$work/candidate/lower.log" 2>&1; then
  echo "undecided: the candidate was not lowered (see $work/candidate/lower.log)"
  exit 2
fi

# registers are free and both designs start from reset, so a reset value that no output sees is equal
cat >"$work/job.yaml" <<EOF
input_paths:
  - ['golden/ref.v', 'golden/ref.v.boxes']
  - ['candidate/net.v', 'golden/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
coarse_cells: true
fine_cells: both
golden_x: dont_care
mode: reset
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
budget_wall_s: $wall
report_json: 'report.json'
trace_vcd: 'difference.vcd'
EOF

(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.log" 2>&1
status=$?
verdict=$(grep -o 'Verdict: .*' "$work/eqcheck.log" | tail -n 1)
case $status in
  0)
    echo "proved: $verdict"
    exit 0
    ;;
  1)
    echo "differs: $verdict"
    exit 1
    ;;
  *)
    echo "undecided (exit $status): ${verdict:-see $work/eqcheck.log}"
    exit 2
    ;;
esac
