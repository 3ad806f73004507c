rtl/obs/omr_obs.v
