#!/usr/bin/env bash
# Synthesis and slow-corner timing of one configuration with the OpenROAD flow on ASAP7.
# Usage: syn/synth.sh CONFIG [UNIT]
#   CONFIG  enclosure (syn/config_enclosure.mk) or boot (syn/config_boot.mk)
#   UNIT    optional unit module (omr_txb, ...): synthesize that unit alone, with the
#           parameters that omr_top gives it in CONFIG (OMR_UNIT in the configuration file)
# Steps, each printing one PASS or FAIL line:
#   1. copy rtl/ and syn/ to build/syn/tree-NAME and run the flow on that copy, so that edits
#      during the run do not reach it (the script itself is read whole before it starts);
#   2. the flow's synthesis (make synth of the OpenROAD flow) in build/syn/NAME;
#   3. OpenSTA (in openroad) on the synthesized netlist, no wires and ideal clocks: setup at
#      the slow corner WC and hold at the fast corner BC, against syn/omr.sdc, first as the flow
#      wrote it (*_synth), then after the resizer's pre-placement repair of slew and
#      capacitance (*_repaired); reports in build/syn/NAME/timing/;
#   4. the goal: no negative setup slack at WC in either clock group after the repair. A
#      negative slack is a FAIL, and the script exits non-zero. Hold before clock tree
#      synthesis is reported only.
# Environment: FLOW_HOME (the OpenROAD flow), NUM_CORES (default: nproc, at most 4);
#   OMR_TIMING_ONLY=1 repeats steps 3 and 4 on the netlist of an earlier run.
set -uo pipefail

# The body is one function, read whole before it runs, so an edit of this file during a run
# does not change the run.
main() {

cfg=${1:-}
unit=${2:-}
case "$cfg" in
  enclosure | boot) ;;
  *)
    echo "usage: syn/synth.sh enclosure|boot [UNIT]" >&2
    exit 2
    ;;
esac

root=$(cd "$(dirname "$0")/.." && pwd)
name=$cfg${unit:+-$unit}
tree=$root/build/syn/tree-$name
work=$root/build/syn/$name
tdir=$work/timing
cores=${NUM_CORES:-$(nproc)}
((cores > 4)) && cores=4

line() { printf '%-15s %-40s %6ss  %s\n' "$1" "$2" "$3" "$4"; }

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  line FAIL "synth:$name" 0 "(FLOW_HOME does not name the OpenROAD flow)"
  exit 1
fi

timing_only=${OMR_TIMING_ONLY:-0}
if [[ $timing_only == 1 && ! -f $tree/syn/config_$cfg.mk ]]; then
  line FAIL "synth:$name:timing" 0 "(OMR_TIMING_ONLY=1 but $tree holds no earlier run)"
  exit 1
fi

flow=(nice -n 15 make --no-print-directory -f "$FLOW_HOME/Makefile"
  "DESIGN_CONFIG=$tree/syn/config_$cfg.mk" "WORK_HOME=$work" "NUM_CORES=$cores"
  ${unit:+"OMR_UNIT=$unit"})

if [[ $timing_only != 1 ]]; then
  # 1. Snapshot of the sources, with the revision and local changes it was taken from.
  rm -rf "$tree" "$work"
  mkdir -p "$tree" "$work"
  cp -r "$root/rtl" "$root/syn" "$tree/"
  {
    git -C "$root" describe --always --dirty 2>/dev/null || echo "not a git work tree"
    git -C "$root" status --porcelain rtl syn 2>/dev/null
  } >"$tree/SOURCE"

  # 2. Synthesis.
  start=$SECONDS
  "${flow[@]}" synth >"$work/synth.log" 2>&1 </dev/null
  rc=$?
  if [[ $rc -ne 0 ]]; then
    line FAIL "synth:$name" $((SECONDS - start)) "$work/synth.log  (exit $rc)"
    exit 1
  fi
  line PASS "synth:$name" $((SECONDS - start)) "$work/synth.log"
fi
rm -rf "$tdir"
mkdir -p "$tdir"

# 3. Timing. The Tcl below runs inside the flow's environment (make run), which has read the
# libraries of both corners, the macros, the netlist and the SDC through the flow's load_design.
cat >"$tdir/timing.tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set tdir $::env(OMR_TIMING_DIR)
set ps 1e12
# Failing endpoints listed and classified per clock group: the worst ones up to this count
# (the total count is always reported).
set max_list 20000

# The flow names standard cells by number (_123_); a flop is named by its output net, which
# carries the RTL register name. Macros and ports keep their names.
proc reg_of {pin_name} {
  set i [string last "/" $pin_name]
  if {$i < 0} { return $pin_name }
  set inst [string range $pin_name 0 [expr {$i - 1}]]
  if {![regexp {^_[0-9]+_$} $inst]} { return $inst }
  foreach q {Q QN} {
    set p [get_pins -quiet "$inst/$q"]
    if {[llength $p]} {
      set n [get_nets -quiet -of_objects $p]
      if {[llength $n]} { return [get_full_name $n] }
    }
  }
  return $inst
}

# Unit of a register name: the first u_* level below u_top (or below the top when a unit is
# synthesized alone), "top" for omr_top's own logic, "port" for a top-level port, "unnamed"
# for a flop whose output net has no RTL name.
proc unit_of {reg} {
  if {[regexp {^_[0-9]+_$} $reg]} { return "unnamed" }
  if {[string first "." $reg] < 0 && ![regexp {^u_} $reg]} { return "port" }
  regsub {^u_top\.} $reg {} r
  if {[regexp {^(u_[A-Za-z0-9_]+)([.]|$)} $r -> u]} { return $u }
  return "top"
}

# Path class: the register with bit and generate indices folded.
proc stem_of {reg} {
  regsub {^u_top\.} $reg {} s
  regsub -all {\[[0-9]+\]} $s {[*]} s
  regsub {\$_[A-Z0-9_]+_$} $s {} s
  return $s
}

proc clock_of {pe} {
  set c [$pe target_clk]
  if {$c == "NULL" || $c == ""} { return "unclocked" }
  return [get_name $c]
}

# One view: worst slack per clock group, failing endpoints by unit and by path class, ten
# worst paths. delay is max (setup, scene WC) or min (hold, scene BC).
proc report_view {tag delay scene} {
  global tdir ps max_list
  set f [open "$tdir/$tag.txt" w]
  puts $f "view $tag: [expr {$delay eq "max" ? "setup" : "hold"}], scene $scene"
  puts $f ""
  puts $f "worst slack per clock group (ps):"
  foreach pe [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
                -endpoint_path_count 1] {
    puts $f [format "  %-12s %10.1f" [clock_of $pe] [expr {[$pe slack] * $ps}]]
  }
  puts $f ""
  puts $f "failing endpoints, all groups: [sta::endpoint_violation_count $delay]"
  set fails [find_timing_paths -path_delay $delay -scenes $scene -group_path_count $max_list \
               -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
  puts $f "listed and classified below: [llength $fails] (at most $max_list per clock group)"
  array set n {}
  array set w {}
  array set t {}
  array set cn {}
  array set cw {}
  set ef [open "$tdir/$tag.endpoints.txt" w]
  puts $ef "# slack_ps clock start_unit end_unit startpoint endpoint (register names)"
  foreach pe $fails {
    set s [expr {[$pe slack] * $ps}]
    set clk [clock_of $pe]
    set sp [reg_of [get_full_name [[[$pe path] start_path] pin]]]
    set ep [reg_of [get_full_name [$pe pin]]]
    set su [unit_of $sp]
    set eu [unit_of $ep]
    puts $ef [format "%.1f %s %s %s %s %s" $s $clk $su $eu $sp $ep]
    set k "$clk $eu"
    if {![info exists n($k)]} { set n($k) 0; set w($k) $s; set t($k) 0.0 }
    incr n($k)
    set t($k) [expr {$t($k) + $s}]
    set c "$su:[stem_of $sp] -> $eu:[stem_of $ep]"
    if {![info exists cn($c)]} { set cn($c) 0; set cw($c) $s }
    incr cn($c)
  }
  close $ef
  puts $f ""
  puts $f "listed failing endpoints by clock and endpoint unit:"
  puts $f [format "  %-10s %-14s %9s %11s %14s" clock unit endpoints "worst (ps)" "sum (ps)"]
  foreach k [lsort [array names n]] {
    puts $f [format "  %-10s %-14s %9d %11.1f %14.1f" {*}$k $n($k) $w($k) $t($k)]
  }
  puts $f ""
  puts $f "path classes (unit:start register -> unit:end register), worst first, first 80:"
  set cl {}
  foreach c [array names cn] { lappend cl [list $cw($c) $cn($c) $c] }
  set i 0
  foreach e [lsort -real -index 0 $cl] {
    if {[incr i] > 80} { break }
    puts $f [format "  %9.1f ps %7d ep  %s" {*}$e]
  }
  close $f
  report_checks -path_delay $delay -scenes $scene -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout capacitance slew net} -digits 1 > "$tdir/$tag.paths.txt"
}

# Instances and area: macros by unit (instance names), flops by unit (output net names), the
# remaining standard cells in one line, since the flow leaves them unnamed after mapping.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set cnt {}
array set area {}
array set masters {}
foreach inst [$block getInsts] {
  set m [$inst getMaster]
  set a [expr {double([$m getWidth]) * [$m getHeight] / $dbu / $dbu}]
  if {[$m isBlock]} {
    set u [unit_of [$inst getName]]
    set k "$u macro"
    set mn [$m getName]
    if {![info exists masters($mn)]} { set masters($mn) 0 }
    incr masters($mn)
    set k2 "$u $mn"
    if {![info exists cnt($k2)]} { set cnt($k2) 0; set area($k2) 0.0 }
    incr cnt($k2)
    set area($k2) [expr {$area($k2) + $a}]
  } elseif {[$m isSequential]} {
    set k "[unit_of [reg_of "[$inst getName]/Q"]] flop"
  } else {
    set k "(all) logic"
  }
  if {![info exists cnt($k)]} { set cnt($k) 0; set area($k) 0.0 }
  incr cnt($k)
  set area($k) [expr {$area($k) + $a}]
}
set f [open "$tdir/area.txt" w]
puts $f "instances and area (um2, LEF outlines) by unit and kind (macro lines by master follow"
puts $f "each unit's macro total):"
puts $f [format "  %-16s %-20s %9s %14s" unit kind instances area]
set tc 0
set ta 0.0
foreach k [lsort [array names cnt]] {
  set kind [lindex $k 1]
  if {$kind eq "macro" || $kind eq "flop" || $kind eq "logic"} {
    set tc [expr {$tc + $cnt($k)}]
    set ta [expr {$ta + $area($k)}]
  }
  puts $f [format "  %-16s %-20s %9d %14.1f" {*}$k $cnt($k) $area($k)]
}
puts $f [format "  %-16s %-20s %9d %14.1f" total "" $tc $ta]
puts $f ""
puts $f "macros by master:"
foreach k [lsort [array names masters]] { puts $f [format "  %-22s %6d" $k $masters($k)] }
close $f
report_design_area > "$tdir/design_area.txt"

report_view setup_synth max WC
report_view hold_synth min BC
set f [open "$tdir/erc_synth.txt" w]
puts $f "max slew violations: [sta::max_slew_violation_count]"
puts $f "max capacitance violations: [sta::max_capacitance_violation_count]"
close $f
# No fanout limit is set; OpenROAD crashes counting fanout violations on these netlists.
report_check_types -max_slew -max_capacitance -violators >> "$tdir/erc_synth.txt"

# The mapper buffers the nets it sees, but not the loads of macro pins, which it does not know:
# one gate may drive a whole macro data bus. The resizer's pre-placement repair buffers every
# net over the Liberty slew and capacitance limits (no wires, no sizing for timing), as the
# flow does again at placement; the second view is timed after it.
repair_design -pre_placement
report_design_area >> "$tdir/design_area.txt"
report_view setup_repaired max WC
report_view hold_repaired min BC
puts "OMR_TIMING_DONE"
EOF

start=$SECONDS
OMR_TIMING_DIR=$tdir "${flow[@]}" run "RUN_SCRIPT=$tdir/timing.tcl" RUN_LOG_NAME_STEM=omr_timing \
  >"$tdir/timing.log" 2>&1 </dev/null
rc=$?
if [[ $rc -ne 0 ]] || ! grep -q '^OMR_TIMING_DONE' "$tdir/timing.log" ||
  [[ ! -s $tdir/setup_synth.txt || ! -s $tdir/setup_repaired.txt ]]; then
  line FAIL "synth:$name:timing" $((SECONDS - start)) "$tdir/timing.log  (exit $rc or no report)"
  exit 1
fi
line PASS "synth:$name:timing" $((SECONDS - start)) "$tdir/"

# 4. Goal: every clock group's worst setup slack at WC is not negative, after the repair.
rep=$tdir/setup_repaired.txt
bad=$(awk '/^worst slack per clock/ {on = 1; next} on && NF == 2 {if ($2 < 0) print $1} \
  on && NF != 2 {on = 0}' "$rep")
groups=$(awk '/^worst slack per clock/ {on = 1; next} on && NF == 2 {n++} on && NF != 2 {on = 0} \
  END {print n + 0}' "$rep")
if [[ $groups -eq 0 ]]; then
  line FAIL "synth:$name:setup-WC" 0 "$rep  (no clock group reported)"
  exit 1
fi
if [[ -n "$bad" ]]; then
  line FAIL "synth:$name:setup-WC" 0 "$rep  (negative slack: $(echo $bad))"
  exit 1
fi
line PASS "synth:$name:setup-WC" 0 "$rep"
}

main "$@"
exit $?
