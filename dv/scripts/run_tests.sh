#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : Run listed tests and unit testbenches, then summarize
# =============================================================================

set -uo pipefail

sim=$1
list=$2
known=$3
log_dir=$4
shift 4
unit_dirs=("$@")

mkdir -p "$log_dir"
passed=0
failed=0
known_failed=0

report() {
  local name=$1 status=$2 detail=$3
  case $status in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-44s %-5s %s\n' "$name" "$status" "$detail"
}

# Pattern of a test's entry in the known-issue list: name /pattern/ reason
known_pattern() {
  local entry
  entry=$(grep -m1 -E "^$1[[:space:]]" "$known" 2>/dev/null)
  [[ $entry =~ ^[^[:space:]]+[[:space:]]+/([^/]+)/ ]] && echo "${BASH_REMATCH[1]}"
}

# A failure is the known one only when the test reached its verdict, the
# scoreboard found no error and every FAIL line of the log matches the pattern
known_failure() {
  local name=$1 log=$2 rc=$3 pattern
  pattern=$(known_pattern "$name") || return 1
  [ "$rc" -eq 0 ] && grep -q "^RESULT $name FAIL" "$log" || return 1
  grep -q 'scoreboard errors: 0$' "$log" || return 1
  grep -q -E 'SCOREBOARD ERROR|%Error' "$log" && return 1
  grep -E '^FAIL' "$log" | grep -q -E "$pattern" || return 1
  ! grep -E '^FAIL' "$log" | grep -q -v -E "$pattern"
}

# One top-level test; its verdict goes to a file read back in list order
run_one() {
  local name=$1 seconds=$2 plusargs=$3
  local log="$log_dir/$name.log" verdict="$log_dir/$name.verdict"
  local start rc elapsed figure reason pattern
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$seconds" "$sim" +test="$name" +verilator+rand+reset+2 +verilator+seed+7 \
    +cases="${CASES:-build/verif/cases}" $plusargs </dev/null >"$log" 2>&1
  rc=$?
  elapsed=$(( $(date +%s) - start ))
  figure=$(grep -E '^(DISPATCH|PERF|first access)' "$log" | head -3 | tr '\n' ' ')
  if [ $rc -eq 124 ]; then
    echo "FAIL time-out after ${seconds}s" >"$verdict"
  elif grep -q "^RESULT $name PASS" "$log" && [ $rc -eq 0 ]; then
    echo "PASS ${elapsed}s $figure" >"$verdict"
  elif known_failure "$name" "$log" "$rc"; then
    reason=$(grep -m1 -E '^FAIL' "$log" | cut -c1-110)
    echo "KNOWN $reason" >"$verdict"
  else
    # Lines of the known failure are skipped, so the reason is the other one
    pattern=$(known_pattern "$name") || pattern='^$'
    reason=$(grep -E 'FAIL|ERROR|Error|Assertion' "$log" | grep -v -E "$pattern" | head -1 |
      cut -c1-110)
    echo "FAIL ${reason:-exit code $rc}" >"$verdict"
  fi
}

# Top-level tests, JOBS at a time and the longest time limits first, so that
# no long test is left running alone at the end. Reports keep the list order.
names=()
while read -r name _; do
  names+=("$name")
  rm -f "$log_dir/$name.verdict"
done < <(grep -vE '^[[:space:]]*(#|$)' "$list")

while read -r name seconds plusargs; do
  [ -x "$sim" ] || break
  while [ "$(jobs -rp | wc -l)" -ge "${JOBS:-2}" ]; do
    wait -n
  done
  run_one "$name" "${seconds:-300}" "$plusargs" &
done < <(grep -vE '^[[:space:]]*(#|$)' "$list" | sort -s -k2,2nr)

# Unit testbenches, each through its own Makefile or run script, in the same
# pool as the top-level tests
run_unit() {
  local dir=$1 log=$2 rc
  if [ -x "$dir/run" ]; then
    "$dir/run" </dev/null >"$log" 2>&1
  elif [ -f "$dir/Makefile" ]; then
    if grep -qE '^test:' "$dir/Makefile"; then
      make -C "$dir" test </dev/null >"$log" 2>&1
    else
      make -C "$dir" </dev/null >"$log" 2>&1
    fi
  else
    echo "no Makefile or run script" >"$log"
    false
  fi
  rc=$?
  echo "$rc" >"$log.rc"
}

for dir in "${unit_dirs[@]}"; do
  log="$log_dir/unit_$(basename "$dir").log"
  rm -f "$log.rc"
  while [ "$(jobs -rp | wc -l)" -ge "${JOBS:-2}" ]; do
    wait -n
  done
  run_unit "$dir" "$log" &
done
wait

for name in "${names[@]}"; do
  if [ ! -x "$sim" ]; then
    report "$name" FAIL "simulator not built"
  elif [ -f "$log_dir/$name.verdict" ]; then
    read -r status detail <"$log_dir/$name.verdict"
    report "$name" "$status" "$detail"
  else
    report "$name" FAIL "no verdict"
  fi
done

for dir in "${unit_dirs[@]}"; do
  name="unit_$(basename "$dir")"
  log="$log_dir/$name.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo "no exit code")
  summary=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ "$rc" = 0 ]; then
    report "$name" PASS "$summary"
  else
    report "$name" FAIL "${summary:-exit code $rc, see $log}"
  fi
done

echo "$passed passed, $failed failed ($known_failed known issues)"
[ $failed -eq 0 ]
