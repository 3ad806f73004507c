# Omaha-RNIC timing constraints (ASAP7 units: picoseconds), for a whole configuration (clock
# ports core_clk, mac_clk) and for one unit alone (clock ports clk and, in the TX frame builder
# and the RX parser, mac_clk).
# core_clk 400 MHz, mac_clk 312.5 MHz, asynchronous to each other. Every crossing is inside the
# common cells omr_async_fifo and omr_sync: Gray pointers, handshake levels and the FIFO's flags
# into synchronizer first stages or read-side registers. They are timed, not cut: a path from
# one clock to the other has at most one period of the faster clock (max delay, clock latency
# ignored), so that the bits of a Gray value arrive within one sampling period of each other.
# The hold check between unrelated edges has no meaning and is replaced by a zero minimum.
# syn/report.sh checks that every inter-clock path ends in an omr_sync stage or a FIFO register.
set core_period 2500
set mac_period 3200
set core_port [expr {[llength [get_ports -quiet core_clk]] ? "core_clk" : "clk"}]
set has_mac [llength [get_ports -quiet mac_clk]]
create_clock -name core_clk -period $core_period [get_ports $core_port]
if {$has_mac} {
  create_clock -name mac_clk -period $mac_period [get_ports mac_clk]
  set cdc_max [expr {min($core_period, $mac_period)}]
  set_max_delay $cdc_max -ignore_clock_latency -from [get_clocks core_clk] \
    -to [get_clocks mac_clk]
  set_max_delay $cdc_max -ignore_clock_latency -from [get_clocks mac_clk] \
    -to [get_clocks core_clk]
  set_min_delay 0 -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks mac_clk]
  set_min_delay 0 -ignore_clock_latency -from [get_clocks mac_clk] -to [get_clocks core_clk]
}

# Port delays against SoC flops on the same clocks. Maximum: a fifth of the period on each side
# of every port, so a boundary path has at least three fifths of a cycle inside the block.
# Minimum: zero. An input may change at the clock edge (the SoC flop's clock-to-Q and wire
# counted as nothing), so the hold check from each input to its first register stands on the
# block's own path; an output must not change before the clock edge at the port. The MAC
# client ports and mac_rst are on mac_clk, every other port on core_clk.
set core_io [expr {$core_period / 5}]
set mac_io [expr {$mac_period / 5}]
set mac_pat {^(mac_rst|s_axis_rx_.*|m_axis_tx_.*)$}
set core_in {}
set core_out {}
set mac_in {}
set mac_out {}
foreach p [all_inputs -no_clocks] {
  if {[regexp $mac_pat [get_name $p]]} { lappend mac_in $p } else { lappend core_in $p }
}
foreach p [all_outputs] {
  if {[regexp $mac_pat [get_name $p]]} { lappend mac_out $p } else { lappend core_out $p }
}
set io_min 0
set_input_delay -max $core_io -clock core_clk $core_in
set_input_delay -min $io_min -clock core_clk $core_in
set_output_delay -max $core_io -clock core_clk $core_out
set_output_delay -min $io_min -clock core_clk $core_out
if {[llength $mac_in]} {
  set_input_delay -max $mac_io -clock mac_clk $mac_in
  set_input_delay -min $io_min -clock mac_clk $mac_in
}
if {[llength $mac_out]} {
  set_output_delay -max $mac_io -clock mac_clk $mac_out
  set_output_delay -min $io_min -clock mac_clk $mac_out
}
