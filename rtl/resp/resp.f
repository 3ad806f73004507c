rtl/resp/omr_resp_fwd.v
rtl/resp/omr_resp_adm.v
rtl/resp/omr_resp_rdn.v
rtl/resp/omr_resp_srbm.v
rtl/resp/omr_resp_srdc.v
rtl/resp/omr_resp_popc.v
rtl/resp/omr_resp_cls_dec.v
rtl/resp/omr_resp_cls.v
rtl/resp/omr_resp_eng_walk.v
rtl/resp/omr_resp_eng_req.v
rtl/resp/omr_resp_eng_pre.v
rtl/resp/omr_resp_eng_pf.v
rtl/resp/omr_resp_eng.v
rtl/resp/omr_resp_scr.v
rtl/resp/omr_resp_ackt.v
rtl/resp/omr_resp_tail.v
rtl/resp/omr_resp_rdt.v
rtl/resp/omr_resp_hd.v
rtl/resp/omr_resp_rfq.v
rtl/resp/omr_resp_nakq.v
rtl/resp/omr_resp_rrg.v
rtl/resp/omr_resp.v
