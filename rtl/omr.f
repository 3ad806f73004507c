// Aggregate RTL file list: one `-f rtl/<unit>/<unit>.f` line per unit. Paths are relative to
// the repository root. The top-level wrappers rtl/top/omr_enclosure_100g.v and
// rtl/top/omr_boot_25g.v are not listed here: each check adds the one it works on.
-f rtl/common/common.f
-f rtl/cq/cq.f
-f rtl/csr/csr.f
-f rtl/ctx/ctx.f
-f rtl/dma/dma.f
-f rtl/ktu/ktu.f
-f rtl/obs/obs.f
-f rtl/resp/resp.f
-f rtl/seg/seg.f
-f rtl/txb/txb.f
-f rtl/desc/desc.f
-f rtl/rxp/rxp.f
-f rtl/retx/retx.f
-f rtl/sched/sched.f
-f rtl/top/top.f
