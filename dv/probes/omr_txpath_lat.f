// Top-level bench plus the requester TX path probes of dv/probes (latency split, rate).
-f dv/tb/omr_tb.f
dv/probes/omr_txpath_lat_probe.sv
dv/probes/omr_txpath_rate_probe.sv
