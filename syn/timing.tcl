# Static timing of the synthesized netlist: OpenSTA inside OpenROAD, run by the flow's make run
# (syn/flow.mk), whose load_design reads both corners' libraries, the macros, the netlist and
# the SDC. Ideal clocks, no wires, no buffering after synthesis. Setup at the slow corner WC,
# hold at the fast corner BC. Reports go to OMR_REPORT_DIR; syn/report.sh reads them.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set d $::env(OMR_REPORT_DIR)

# Worst endpoint of every path group (a clock, or the max-delay crossings), then the worst
# paths by start and end point, and the ten worst in full.
report_checks -path_delay max -scenes WC -group_path_count 1 -format end > $d/setup_worst.txt
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -format summary > $d/setup_paths.txt
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout capacitance slew} -digits 1 > $d/setup_full.txt
report_checks -path_delay min -scenes BC -group_path_count 1 -format end > $d/hold_worst.txt
report_checks -path_delay min -scenes BC -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -format summary > $d/hold_paths.txt

# Every path between the two clocks, one per endpoint, for the crossing check. A unit without
# mac_clk has no crossing; the files then say so, and syn/report.sh prints it.
if {[llength [get_clocks -quiet mac_clk]]} {
  report_checks -path_delay max -scenes WC -from [get_clocks core_clk] \
    -to [get_clocks mac_clk] -group_path_count 100000 -endpoint_path_count 1 -format summary \
    > $d/cdc_core_mac.txt
  report_checks -path_delay max -scenes WC -from [get_clocks mac_clk] \
    -to [get_clocks core_clk] -group_path_count 100000 -endpoint_path_count 1 -format summary \
    > $d/cdc_mac_core.txt
} else {
  foreach f {cdc_core_mac cdc_mac_core} {
    set fh [open $d/$f.txt w]
    puts $fh "one clock: no mac_clk in this design"
    close $fh
  }
}

# Unconstrained endpoints, unclocked registers, missing port delays; slew and load limits.
check_setup -verbose > $d/check_setup.txt
report_check_types -max_slew -max_capacitance -violators > $d/erc.txt

set f [open $d/done w]
puts $f "timing reports complete"
close $f
