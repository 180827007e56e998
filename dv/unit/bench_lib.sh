# Result counting and tool checks shared by the unit bench scripts, which
# source this file from the repository root. Every bench ends with the line
# "N passed, M failed" that scripts/run_units.sh sums.
passed=0
failed=0

# Flops and bench variables start from random values, as on the netlist.
random_start=+verilator+rand+reset+2

# Verilator reports an elaboration $error or $fatal, such as an unsupported
# parameter set, as a warning that -Wno-fatal lets through. Every bench build
# passes these flags so that both stop the build instead.
elaboration_errors=(-Werror-USERERROR -Werror-USERFATAL)

# One check from an exit status: 0 passes, anything else fails with a reason.
count() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL: $2"
  fi
  first_failure_stop
}

# With WZ_FIRST_FAILURE set (the mutant runner sets it), the bench ends at its
# first failed check, because the runner needs only to know that it failed.
first_failure_stop() {
  if [[ -n "${WZ_FIRST_FAILURE:-}" && "$failed" -gt 0 ]]; then
    echo "$passed passed, $failed failed (stopped at the first failure)"
    exit 1
  fi
}

# Marks a simulation stopped by its wall-clock limit (exit status 124 of
# timeout), which the mutant runner reads as not run rather than as a kill.
timeout_check() {
  if [[ "$1" -eq 124 ]]; then
    echo "TIMEOUT: $2"
  fi
  return 0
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
  if [[ "$rc" -eq 124 ]]; then
    echo "TIMEOUT: $what (see $log)"
  fi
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
  first_failure_stop
}

# Runs a vector generator that writes the folder $1, or copies that folder from
# WZ_VECTOR_CACHE (the Makefile sets it) when a run with the same key wrote it.
# The key is a hash of the model and bench generator sources, the engine's
# filler block recipes, the Python, NumPy and py3gpp versions and the words of
# $2, which name the generator and its arguments. A mutant copy of the RTL so
# reuses the vectors of the unchanged model.
# Usage: cached_vectors DIR KEY COMMAND...
cached_vectors() {
  local dir=$1 words=$2 key cache staging
  shift 2
  rm -rf "$dir"
  if [[ -n "${WZ_VECTOR_CACHE:-}" ]]; then
    key=$( (cat dv/model/wz_model/*.py dv/unit/*/*.py dv/tests/cases/engine_filler_blocks.txt; echo "$words"
      python3 -c 'import sys, importlib.metadata as m; print(sys.version, m.version("numpy"), m.version("py3gpp"))'
    ) | sha256sum | cut -c1-16)
    cache=$WZ_VECTOR_CACHE/${words%% *}_$key
    if [[ -f "$cache/complete" ]]; then
      echo "vectors from $cache"
      cp -r "$cache" "$dir" && rm -f "$dir/complete"
      return
    fi
  fi
  "$@" || return
  [[ -n "${cache:-}" ]] || return 0
  # A whole copy is moved into place, so a reader never sees a partial one.
  mkdir -p "$WZ_VECTOR_CACHE"
  staging=$(mktemp -d "$WZ_VECTOR_CACHE/.vectors_XXXXXX")
  { cp -r "$dir"/. "$staging"/ && touch "$staging/complete" && mv -T "$staging" "$cache" 2>/dev/null; } ||
    rm -rf "$staging"
  return 0
}
