rtl/seg/omr_seg_intake.v
rtl/seg/omr_seg_wqe.v
rtl/seg/omr_seg_hdr.v
rtl/seg/omr_seg_emit.v
rtl/seg/omr_seg_sge.v
rtl/seg/omr_seg_load.v
rtl/seg/omr_seg_eng.v
rtl/seg/omr_seg_slot.v
rtl/seg/omr_seg_ctl.v
rtl/seg/omr_seg_wake.v
rtl/seg/omr_seg.v
