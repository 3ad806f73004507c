rtl/txb/omr_txb_hsum.v
rtl/txb/omr_txb_pair.v
rtl/txb/omr_txb_fin.v
rtl/txb/omr_txb_rawsum.v
rtl/txb/omr_txb_ing.v
rtl/txb/omr_txb_beat.v
rtl/txb/omr_txb_egr.v
rtl/txb/omr_txb.v
