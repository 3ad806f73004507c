#!/usr/bin/env bash
# Reads one synthesis run's reports (syn/flow.mk) and writes timing/summary.txt: cells, flops
# and macros per unit (the flow's synth_stat.txt, one module per unit), worst slack per path
# group, the 20 worst setup paths by start and end point, the crossing check, check_setup.
# Prints one PASS or FAIL line. FAIL: a report missing or not parsed, a path between the clocks
# that does not start and end in the asynchronous FIFOs ($SYN_CDC_CELLS), a finding of
# check_setup, negative setup slack. Hold (ideal clocks, before clock tree synthesis) is listed.
# Usage: syn/report.sh WORK_DIR NAME
set -uo pipefail
w=$1 name=$2 t=$1/timing
out=$t/summary.txt
cdc=${SYN_CDC_CELLS:-u_txf u_rxf}
fail() {
  printf 'FAIL            %-32s %6ss  %s  (%s)\n' "synth:$name:report" 0 "$out" "$*"
  exit 1
}
stat=$(ls "$w"/reports/asap7/*/base/synth_stat.txt 2>/dev/null | head -1)
[[ -f $t/done && -n $stat ]] || fail "timing or synth_stat report missing"
for f in setup_worst setup_paths hold_worst hold_paths cdc_core_mac cdc_mac_core; do
  [[ -f $t/$f.txt ]] || fail "$f.txt missing"
done

# Per module of synth_stat.txt: standard cells, flops, macros (fakeram, fakeregfile), area.
awk '/^=== .* ===$/ { m = $2; next }
  m != "" && m != "design" && NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /_ASAP7_75t_|^fake/ {
    if ($3 ~ /^fake/) mac[m] += $1; else cel[m] += $1
    if ($3 ~ /^(DFF|SDF|ASYNC_DFF)/) ff[m] += $1
    ar[m] += $2; seen[m] = 1 }
  END { for (m in seen) { u = m; sub(/^[^$]*\$/, "", u); sub(/^.*\.u_top\./, "", u)
          printf "  %-24s %9d %9d %6d %12.1f\n", u, cel[m], ff[m], mac[m], ar[m]
          tc += cel[m]; tf += ff[m]; tm += mac[m]; ta += ar[m] }
        printf "  %-24s %9d %9d %6d %12.1f\n", "total", tc, tf, tm, ta }' \
  "$stat" | sort -k1,1 >"$t/units.txt"
grep -q '^  total' "$t/units.txt" && [[ $(wc -l <"$t/units.txt") -gt 1 ]] ||
  fail "no cell counts parsed from $stat"

# Worst slack per path group from a -format end report: the first endpoint after a heading.
worst() {
  awk '/^(max|min)_delay\/(setup|hold) group / { g = $0; sub(/^.* group /, "", g); gsub(/ /, "_", g)
    want = 1; next }
    want && NF >= 5 && $(NF) ~ /^\((MET|VIOLATED)\)$/ { printf "  %-12s %10.1f\n", g, $(NF-1);
      want = 0 }' "$1"
}
worst "$t/setup_worst.txt" >"$t/setup_groups.txt"
worst "$t/hold_worst.txt" >"$t/hold_groups.txt"
one_clock=0
grep -q '^one clock' "$t/cdc_core_mac.txt" && one_clock=1
grep -q core_clk "$t/setup_groups.txt" || fail "worst setup slack of core_clk not parsed"
[[ $one_clock == 1 ]] || grep -q mac_clk "$t/setup_groups.txt" ||
  fail "worst setup slack of mac_clk not parsed"

# Summary rows: startpoint, endpoint, slack (last field numeric).
rows() { awk 'NF >= 5 && $(NF) ~ /^-?[0-9.]+$/ && $2 ~ /^\(/ { print $1, $3, $(NF) }' "$1"; }
rows "$t/setup_paths.txt" | sort -g -k3,3 | head -20 >"$t/setup_top20.txt"
[[ -s $t/setup_top20.txt ]] || fail "no setup path parsed"
rows "$t/cdc_core_mac.txt" >"$t/cdc.txt"
rows "$t/cdc_mac_core.txt" >>"$t/cdc.txt"
pat=$(echo "$cdc" | sed 's/ /|/g')
bad_cdc=$(awk -v p="(^|[./])($pat)[./]" '!($1 ~ p && $2 ~ p)' "$t/cdc.txt" | wc -l)
[[ $one_clock == 1 || -s $t/cdc.txt ]] || fail "no path between the clocks: crossings not timed"

{
  echo "synthesis and timing of $name (syn/flow.mk): setup at the slow corner WC"
  echo
  echo "cells per unit (synth_stat.txt): unit, standard cells, flops, macros, area (um2)"
  cat "$t/units.txt"
  echo
  echo "worst setup slack per path group at WC (ps; path_delay: the clock crossings):"
  cat "$t/setup_groups.txt"
  echo "worst hold slack per path group at BC (ps; ideal clocks, reported only):"
  cat "$t/hold_groups.txt"
  echo
  echo "20 worst setup paths: startpoint endpoint slack (ps)"
  sed 's/^/  /' "$t/setup_top20.txt"
  echo
  if [[ $one_clock == 1 ]]; then
    echo "paths between the clocks: none, the design has one clock (crossing check not run)"
  else
    echo "paths between the clocks: $(wc -l <"$t/cdc.txt"), outside the FIFOs ($cdc): $bad_cdc"
  fi
  echo "check_setup findings (lines): $(grep -c . "$t/check_setup.txt")"
} >"$out"

[[ $bad_cdc -eq 0 ]] || fail "$bad_cdc clock-crossing paths outside $cdc (timing/cdc.txt)"
[[ ! -s $t/check_setup.txt ]] || fail "check_setup findings (timing/check_setup.txt)"
neg=$(awk '$2 < 0 { print $1 }' "$t/setup_groups.txt" | tr '\n' ' ')
[[ -z $neg ]] || fail "negative setup slack: $neg"
printf 'PASS            %-32s %6ss  %s\n' "synth:$name:report" 0 "$out"
