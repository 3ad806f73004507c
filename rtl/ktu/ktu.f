rtl/ktu/omr_ktu_walk.v
rtl/ktu/omr_ktu.v
