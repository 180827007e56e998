# Result counting and tool checks shared by the unit bench scripts, which
# source this file from the repository root. Every bench ends with the line
# "N passed, M failed" that scripts/run_units.sh sums.
passed=0
failed=0

# One check from an exit status: 0 passes, anything else fails with a reason.
count() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL: $2"
  fi
}

# Stops the bench with a failure when a tool it needs is missing.
need_tools() {
  local tool
  for tool in "$@"; do
    if ! command -v "$tool" >/dev/null; then
      count 1 "$tool not found"
      echo "$passed passed, $failed failed"
      exit 1
    fi
  done
}

# Adds the closing "N passed, M failed" line of a simulation log to the
# totals. A log without that line or a nonzero exit status (the optional third
# argument) is one failure. A log that reports no failure but holds a
# Verilator error, a failed assertion or an ERROR line is one more.
tally_log() {
  local log=$1 what=$2 rc=${3:-0} line p f
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z "$line" || "$rc" -ne 0 ]]; then
    count 1 "$what: no result or exit status $rc (see $log)"
    return
  fi
  echo "$what: $line"
  p=$(echo "$line" | awk '{print $1}')
  f=$(echo "$line" | awk '{print $3}')
  passed=$((passed + p))
  failed=$((failed + f))
  if [[ "$f" == 0 ]] && grep -q '^%Error\|Assertion failed\|^ERROR' "$log"; then
    count 1 "$what: error line in a passing log (see $log)"
  fi
}
