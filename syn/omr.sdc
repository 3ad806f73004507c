# Omaha-RNIC timing constraints (ASAP7 units: picoseconds).
# core_clk 400 MHz, mac_clk 312.5 MHz, asynchronous to each other. Every crossing is inside the
# common cells omr_async_fifo and omr_sync: Gray pointers, handshake levels and the FIFO's flags
# into synchronizer first stages or read-side registers. They are timed, not cut: a path from
# one clock to the other has at most one period of the faster clock (max delay, clock latency
# ignored), so that the bits of a Gray value arrive within one sampling period of each other.
# The hold check between unrelated edges has no meaning and is replaced by a zero minimum.
# syn/report.sh checks that every inter-clock path ends in an omr_sync stage or a FIFO register.
set core_period 2500
set mac_period 3200
create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name mac_clk -period $mac_period [get_ports mac_clk]

set cdc_max [expr {min($core_period, $mac_period)}]
set_max_delay $cdc_max -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks mac_clk]
set_max_delay $cdc_max -ignore_clock_latency -from [get_clocks mac_clk] -to [get_clocks core_clk]
set_min_delay 0 -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks mac_clk]
set_min_delay 0 -ignore_clock_latency -from [get_clocks mac_clk] -to [get_clocks core_clk]

# Port delays: a fifth of the period on each side of every port, so a boundary path has at
# least three fifths of a cycle inside the block. The MAC client ports and mac_rst are on
# mac_clk, every other port on core_clk.
set core_io [expr {$core_period / 5}]
set mac_io [expr {$mac_period / 5}]
set core_ports {core_rst m_axi_* s_axil_* irq*}
set mac_ports {mac_rst s_axis_rx_* m_axis_tx_*}
set_input_delay $core_io -clock core_clk [get_ports -filter "direction == input" $core_ports]
set_output_delay $core_io -clock core_clk [get_ports -filter "direction == output" $core_ports]
set_input_delay $mac_io -clock mac_clk [get_ports -filter "direction == input" $mac_ports]
set_output_delay $mac_io -clock mac_clk [get_ports -filter "direction == output" $mac_ports]
