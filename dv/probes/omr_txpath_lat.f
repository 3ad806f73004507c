// Top-level bench plus the latency split probe (dv/probes/omr_txpath_lat_probe.sv).
-f dv/tb/omr_tb.f
dv/probes/omr_txpath_lat_probe.sv
