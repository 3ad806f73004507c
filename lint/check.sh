#!/usr/bin/env bash
# Runs one check and prints one line: PASS or FAIL, its name, seconds and log.
# Usage: lint/check.sh [--silent] NAME LOG COMMAND [ARG ...]
# The check passes if COMMAND exits 0 and, with --silent, also prints nothing.
set -uo pipefail
silent=0
if [[ "${1:-}" == "--silent" ]]; then silent=1; shift; fi
name=$1 log=$2
shift 2
mkdir -p "$(dirname "$log")"
start=$SECONDS
echo "$*" >"$log.cmd"
"$@" >"$log" 2>&1 </dev/null
rc=$?
secs=$((SECONDS - start))
if [[ $rc -eq 0 && ( $silent -eq 0 || ! -s "$log" ) ]]; then
  printf 'PASS            %-32s %6ss  %s\n' "$name" "$secs" "$log"
  exit 0
fi
[[ $rc -eq 0 ]] && reason="output on a silent check" || reason="exit $rc"
printf 'FAIL            %-32s %6ss  %s  (%s)\n' "$name" "$secs" "$log" "$reason"
exit 1
