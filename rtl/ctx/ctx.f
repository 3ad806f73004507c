rtl/ctx/omr_ctx_arb.v
rtl/ctx/omr_ctx_rob.v
rtl/ctx/omr_ctx_lines.v
rtl/ctx/omr_ctx_tag.v
rtl/ctx/omr_ctx_way.v
rtl/ctx/omr_ctx_lookup.v
rtl/ctx/omr_ctx_park.v
rtl/ctx/omr_ctx_exec.v
rtl/ctx/omr_ctx_fill.v
rtl/ctx/omr_ctx_wb.v
rtl/ctx/omr_ctx_brk.v
rtl/ctx/omr_ctx.v
