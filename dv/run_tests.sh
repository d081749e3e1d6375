#!/usr/bin/env bash
# usage: dv/run_tests.sh NAME...   (from the repository root; each NAME has a make target test-NAME)
set -uo pipefail

make_cmd=${MAKE:-make}
jobs=${TEST_JOBS:-1}
known_file=doc/known_issues.rst
log_dir=build/tests
mkdir -p "$log_dir"

if [ $# -eq 0 ]; then
  echo "no tests defined"
  echo "0 passed, 0 failed"
  exit 1
fi

# known-failing tests: the entries "- ``name``: reason" of the section "Failing tests"
declare -A known=()
list_errors=0
if [ -f "$known_file" ]; then
  while IFS=$'\t' read -r name reason; do
    if [ -z "$reason" ]; then
      echo "$known_file: $name has no reason"
      list_errors=$((list_errors + 1))
    fi
    known[$name]=$reason
  done < <(awk '
    /^Failing tests$/ { inside = 1; next }
    inside && /^[A-Z][A-Za-z ]+$/ { inside = 0 }
    inside && /^- ``[^`]+``/ {
      line = $0
      sub(/^- ``/, "", line)
      name = line; sub(/``.*$/, "", name)
      reason = line; sub(/^[^`]*``:?[ ]*/, "", reason)
      print name "\t" reason
    }' "$known_file")
fi

all_tests=${ALL_TESTS:-$*}
for name in "${!known[@]}"; do
  if ! printf '%s\n' $all_tests | grep -qxF -- "$name"; then
    echo "$known_file: $name is not a test"
    list_errors=$((list_errors + 1))
  fi
done

# run
run_one() {
  local name=$1
  local started=$SECONDS
  $make_cmd --no-print-directory "test-$name" >"$log_dir/$name.log" 2>&1
  echo $? >"$log_dir/$name.rc"
  echo "$((SECONDS - started))" >"$log_dir/$name.time"
}
export -f run_one
export make_cmd log_dir

for name in "$@"; do rm -f "$log_dir/$name.rc" "$log_dir/$name.time"; done
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

passed=0
failed=0
known_failing=0
for name in "$@"; do
  rc=$(cat "$log_dir/$name.rc" 2>/dev/null || echo 99)
  seconds=$(cat "$log_dir/$name.time" 2>/dev/null || echo '?')
  if [ -n "${known[$name]+set}" ]; then
    if [ "$rc" -eq 0 ]; then
      echo "UNEXPECTEDLY PASSING $name (${seconds}s), take it off $known_file"
      failed=$((failed + 1))
    else
      echo "known-failing        $name (${seconds}s): ${known[$name]}"
      known_failing=$((known_failing + 1))
    fi
  elif [ "$rc" -eq 0 ]; then
    echo "PASS                 $name (${seconds}s)"
    passed=$((passed + 1))
  else
    echo "FAIL                 $name (${seconds}s), log $log_dir/$name.log"
    tail -n 15 "$log_dir/$name.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

failed=$((failed + list_errors))
[ "$known_failing" -gt 0 ] && echo "$known_failing known-failing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + known_failing)) -gt 0 ]
