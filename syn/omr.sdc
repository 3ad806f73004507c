# Omaha-RNIC timing constraints (ASAP7 units: picoseconds).
# core_clk 400 MHz, mac_clk 312.5 MHz, asynchronous to each other: every crossing is inside the
# common cells omr_async_fifo and omr_sync, so the two clocks form exclusive groups.
set core_period 2500
set mac_period 3200
create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name mac_clk -period $mac_period [get_ports mac_clk]
set_clock_groups -asynchronous -group {core_clk} -group {mac_clk}

# Port delays: a fifth of the period on each side of every port, so a boundary path has at
# least three fifths of a cycle inside the block.
set core_io [expr {$core_period / 5}]
set mac_io [expr {$mac_period / 5}]
set_input_delay $core_io -clock core_clk [all_inputs -no_clocks]
set_output_delay $core_io -clock core_clk [all_outputs]
set_input_delay $mac_io -clock mac_clk [get_ports {s_axis_rx_* m_axis_tx_tready mac_rst}]
set_output_delay $mac_io -clock mac_clk [get_ports {m_axis_tx_tdata* m_axis_tx_tkeep* m_axis_tx_tlast m_axis_tx_tuser m_axis_tx_tvalid}]
