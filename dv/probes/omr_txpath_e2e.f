// End-to-end bench plus the requester TX path probes of dv/probes (latency split, rate).
-f dv/e2e/omr_e2e.f
dv/probes/omr_txpath_lat_probe.sv
dv/probes/omr_txpath_rate_probe.sv
