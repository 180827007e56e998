#!/usr/bin/env bash
# The steps of `make ci`. The steps that need no other step's result (the
# elaboration check, the model tests, the formal proofs and the two top-level
# builds) start in the background beside the unit benches, so that a machine
# with two cores has no idle core while a bench simulates. Every step runs to
# its end, each prints its time, and the script fails if any step failed.
set -u
cd "$(dirname "$0")/.."
make=${MAKE:-make}
mkdir -p build
status=0

step() {
  scripts/timed.sh "$@" || status=1
}

# Starts a step in the background with its output in build/ci_NAME.log.
background() {
  local name=$1
  shift
  scripts/timed.sh "$name" "$@" > "build/ci_$name.log" 2>&1 &
}

# Waits for a background step and prints its output.
collect() {
  local name=$1 pid=$2
  wait "$pid" || status=1
  cat "build/ci_$name.log"
}

step lint $make lint

background elab $make elab
elab_pid=$!
background test-model $make test-model
model_pid=$!
background formal $make formal
formal_pid=$!
# The instrumented top-level builds of test-top, made here while the benches run.
background top-build env WZ_COVERAGE=1 dv/tb/run_suite.sh --build
top_build_pid=$!
step test-unit env WZ_COVERAGE=1 $make test-unit
collect elab $elab_pid
collect test-model $model_pid
collect top-build $top_build_pid

# The tests run once with coverage instrumentation, and the coverage check
# merges their data.
step test-top env WZ_COVERAGE=1 $make test-top
step coverage dv/cov/run.sh --reuse
step mutants $make mutants
collect formal $formal_pid

echo "make ci: $([[ $status == 0 ]] && echo passed || echo failed)"
exit $status
