rtl/retx/omr_retx_fwd.v
rtl/retx/omr_retx_adm.v
rtl/retx/omr_retx_proc.v
rtl/retx/omr_retx_rdp_sge.v
rtl/retx/omr_retx_qrec.v
rtl/retx/omr_retx_rdp.v
rtl/retx/omr_retx_wheel.v
rtl/retx/omr_retx_arm.v
rtl/retx/omr_retx_kick.v
rtl/retx/omr_retx.v
