rtl/obs/omr_obs_tap.v
rtl/obs/omr_obs_trace.v
rtl/obs/omr_obs_dbg.v
rtl/obs/omr_obs_cnt.v
rtl/obs/omr_obs.v
