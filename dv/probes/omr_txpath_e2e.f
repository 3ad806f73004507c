// End-to-end bench plus the latency and rate probes (dv/probes/omr_txpath_lat_probe.sv).
-f dv/e2e/omr_e2e.f
dv/probes/omr_txpath_lat_probe.sv
