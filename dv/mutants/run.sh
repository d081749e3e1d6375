#!/usr/bin/env bash
# usage: dv/mutants/run.sh [--test NAME] ID...   or   dv/mutants/run.sh --enabled   (from the repository root)
# Each mutant is applied to a copy of the tree under build/mutants/ID and its test is run there. A test
# column of the form equiv:TOP asks instead for a proof that module TOP of the copy acts exactly as TOP
# of this tree from reset on (make equiv), and formal:NAME for the proof formal/mutants/NAME.sby of a
# miter between the unit of this tree and the mutated copy, under the environment that the harness
# states. Only a finished proof passes. --test NAME runs the rows against test NAME instead.
set -uo pipefail

table=dv/mutants/mutants.tsv
enabled_file=dv/mutants/enabled_units.txt
waived_file=dv/mutants/waived.txt
out_dir=build/mutants
timeout_seconds=${MUTANT_TIMEOUT:-1800}
make_cmd=${MAKE:-make}
sby_cmd=${SBY:-sby}

if [ ! -f "$table" ]; then
  echo "mutants: $table has not been drawn (dv/mutants/draw.sh)" >&2
  exit 1
fi
mkdir -p "$out_dir"

# words of a file, without comments
list_words() {
  [ -f "$1" ] && sed -E 's/#.*//' "$1" | tr -s ' \t' '\n\n' | grep -v '^$'
}

# result of one mutant: killed, survived, proved, differs, undecided, no-build, gone or no-test
run_one() {
  local id=$1 row unit file line old new test
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "mutants: no row $id" >&2
    return 1
  fi
  IFS=$'\t' read -r _ unit _ _ file line old new test <<<"$row"
  test=${test_override:-$test}
  local work="$out_dir/$id"
  local tree="$work/tree"
  rm -rf "$work"
  mkdir -p "$tree"

  if [ "$test" = TBD ] || [ -z "$test" ]; then
    echo no-test
    return 0
  fi

  # the copy holds everything but build outputs and history
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$tree"

  # the line may have moved since the draw; it must still be there exactly once
  local target
  export OLD="$old" NEW="$new"
  target=$(awk -v n="$line" '{ t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
    NR == n && t == ENVIRON["OLD"] { print NR; exit }' "$tree/$file" 2>/dev/null)
  if [ -z "$target" ]; then
    target=$(awk '{ t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
      t == ENVIRON["OLD"] { hits = hits NR " " } END { n = split(hits, a, " "); if (n == 1) print a[1] }' "$tree/$file" 2>/dev/null)
  fi
  if [ -z "$target" ]; then
    echo gone
    return 0
  fi
  awk -v n="$target" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" >"$tree/$file"
  diff "$file" "$tree/$file" >"$work/mutant.diff"

  # a mutant that does not compile is reported as such, never as killed; the module of the
  # mutated file is elaborated on its own, finding the others by file name
  local top library=()
  top=$(basename "$file" .v)
  for dir in rtl/*/ rtl/common/macros/; do
    library+=(-y "${dir%/}")
  done
  if ! (cd "$tree" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module "$top" \
    +incdir+rtl/include "${library[@]}" "$file") >"$work/build.log" 2>&1; then
    echo no-build
    return 0
  fi

  # a proof row: the equivalence target prints proved, differs or undecided as its last word
  if [[ $test == equiv:* ]]; then
    local verdict
    timeout "$timeout_seconds" $make_cmd --no-print-directory equiv EQUIV_CANDIDATE="$tree" \
      EQUIV_TOP="${test#equiv:}" EQUIV_DIR="$work/equiv" >"$work/test.log" 2>&1
    verdict=$(sed -nE 's/^(proved|differs|undecided)\b.*/\1/p' "$work/test.log" | tail -n 1)
    echo "${verdict:-undecided}"
    return 0
  fi

  # a miter row: every module of the files in formal/mutants/NAME.f takes the suffix _mutant in the
  # copy, and the proof reads both versions; PASS is proved, FAIL differs, anything else is undecided
  if [[ $test == formal:* ]]; then
    local name=${test#formal:} list status verdict modules
    local sources=()
    list=formal/mutants/$name.f
    if [ ! -f "formal/mutants/$name.sby" ] || [ ! -f "$list" ]; then
      echo "mutants: formal/mutants/$name.sby or $list is missing" >"$work/test.log"
      echo undecided
      return 0
    fi
    mapfile -t sources < <(list_words "$list")
    if ! printf '%s\n' "${sources[@]}" | grep -qxF -- "$file"; then
      echo "mutants: $file is not in $list" >"$work/test.log"
      echo undecided
      return 0
    fi
    modules=$(sed -nE 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' "${sources[@]/#/$tree/}" |
      paste -sd '|')
    mkdir -p "$work/formal"
    for source in "${sources[@]}"; do
      sed -E "s/\\b($modules)\\b/\\1_mutant/g" "$tree/$source"
    done >"$work/formal/mutant.v"
    MUTANT_RTL="$work/formal/mutant.v" timeout "$timeout_seconds" $sby_cmd -f "formal/mutants/$name.sby" \
      -d "$work/formal/$name" prove >"$work/test.log" 2>&1
    status=$?
    verdict=$(sed -nE 's/.*DONE \(([A-Z]+).*/\1/p' "$work/test.log" | tail -n 1)
    if [ $status -eq 0 ] && [ "$verdict" = PASS ]; then
      echo proved
    elif [ $status -eq 124 ]; then
      echo timeout
    elif [ "$verdict" = FAIL ]; then
      echo differs
    else
      echo undecided
    fi
    return 0
  fi

  # a wall-clock time-out is no kill, only the testbench's own checks and cycle watchdog are
  (cd "$tree" && timeout "$timeout_seconds" $make_cmd --no-print-directory "test-$test") >"$work/test.log" 2>&1
  case $? in
    0) echo survived ;;
    124) echo timeout ;;
    *) echo killed ;;
  esac
}

test_override=
if [ "${1:-}" = "--test" ]; then
  [ $# -gt 2 ] || { echo "usage: dv/mutants/run.sh --test NAME ID..." >&2; exit 1; }
  test_override=$2
  shift 2
fi

if [ "${1:-}" != "--enabled" ]; then
  [ $# -gt 0 ] || { echo "usage: dv/mutants/run.sh [--test NAME] ID... | --enabled" >&2; exit 1; }
  status=0
  for id in "$@"; do
    result=$(run_one "$id" </dev/null) || exit 1
    echo "$id $result"
    [ "$result" = killed ] || [ "$result" = proved ] || status=1
  done
  exit $status
fi

# every row of the enabled units
enabled=$(list_words "$enabled_file" || true)
if [ -z "$enabled" ]; then
  echo "mutants: no unit is enabled in $enabled_file" >&2
  exit 1
fi

declare -A waived=()
problems=0
if [ -f "$waived_file" ]; then
  while IFS= read -r entry || [ -n "$entry" ]; do
    case "$entry" in '' | '#'*) continue ;; esac
    id=$(sed -E 's/[[:space:]]*#.*//; s/[[:space:]]//g' <<<"$entry")
    reason=$(sed -nE 's/^[^#]*#[[:space:]]*//p' <<<"$entry")
    if [ -z "$reason" ]; then
      echo "mutants: waiver of $id has no reason"
      problems=$((problems + 1))
    fi
    waived[$id]=$reason
  done <"$waived_file"
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "mutants: ${#waived[@]} waivers, at most 2 are allowed"
  problems=$((problems + 1))
fi

# the enabled rows run side by side, each in its own copy
jobs=${MUTANT_JOBS:-$(nproc)}
export -f run_one list_words
export table out_dir timeout_seconds make_cmd sby_cmd test_override
awk -F'\t' '!/^#/ && $1 != "id" { print $1 "\t" $2 }' "$table" | while IFS=$'\t' read -r id unit; do
  grep -qxF -- "$unit" <<<"$enabled" && echo "$id"
done | xargs -r -P "$jobs" -I{} bash -c 'mkdir -p "$out_dir/$1" && run_one "$1" </dev/null >"$out_dir/$1.result"' _ {}

killed=0
survived=0
results="$out_dir/results.tsv"
printf 'id\tunit\ttest\tresult\n' >"$results"
while IFS=$'\t' read -r id unit _ _ _ _ _ _ test; do
  grep -qxF -- "$unit" <<<"$enabled" || continue
  result=$(cat "$out_dir/$id.result" 2>/dev/null || echo missing)
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result" >>"$results"
  case "$result" in
    killed)
      killed=$((killed + 1))
      echo "$id $unit killed by $test"
      ;;
    proved)
      killed=$((killed + 1))
      echo "$id $unit proved equivalent at $test"
      ;;
    survived | differs)
      if [ -n "${waived[$id]+set}" ]; then
        echo "$id $unit survived, waived: ${waived[$id]}"
      else
        survived=$((survived + 1))
        echo "$id $unit SURVIVED $test, see $out_dir/$id"
      fi
      ;;
    no-test)
      problems=$((problems + 1))
      echo "$id $unit has no test named in $table"
      ;;
    undecided | timeout)
      problems=$((problems + 1))
      echo "$id $unit $result at $test, see $out_dir/$id"
      ;;
    *)
      problems=$((problems + 1))
      echo "$id $unit $result: take the row out of $table"
      ;;
  esac
done < <(awk -F'\t' '!/^#/ && $1 != "id"' "$table")

echo "mutants: $killed killed or proved, $survived survived, $problems other problems"
[ "$survived" -eq 0 ] && [ "$problems" -eq 0 ] && [ "$killed" -gt 0 ]
