#!/usr/bin/env bash
# Runs a command and prints its wall time under a name, keeping its exit status.
name=$1
shift
start=$(date +%s)
"$@"
status=$?
echo "time ${name}: $(($(date +%s) - start)) s (exit ${status})"
exit "${status}"
