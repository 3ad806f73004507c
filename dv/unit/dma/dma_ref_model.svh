// dma_ref_model: the transaction-level reference model of the engine's memory effects, written
// from the interface chapter. It holds the expected memory image (the background pattern plus
// every completed write and scatter, byte-exact, with the bytes whose value is unknown after
// a reset under traffic marked don't-care), the in-flight read and write transactions (the
// allocator keeps in-flight reads on distinct 64-byte lines and in-flight writes on distinct
// bytes, so that every AXI burst and every strobed byte belongs to exactly one transaction),
// and the scatter sequence numbering. Expected read data comes from its image, never from the
// memory model's store or the engine.
class dma_ref_model;
  dma_mem           exp;
  bit        [63:0] dc[longint unsigned];
  dma_rd_txn        rd_fly               [$];
  dma_wr_txn        wr_fly               [$];
  dma_wr_txn        wr_last_hit;

  function new();
    exp = new();
  endfunction

  // ---- reads -------------------------------------------------------------------------------
  function bit rd_free(longint unsigned addr, int len);
    longint unsigned lo = addr >> 6;
    longint unsigned hi = (addr + longint'(len) + 63) >> 6;
    if (len == 0) return 1'b1;
    foreach (rd_fly[i]) begin
      if (rd_fly[i].line_lo() < hi && lo < rd_fly[i].line_hi()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void rd_add(dma_rd_txn t);
    if (t.len > 0) rd_fly.push_back(t);
  endfunction

  function void rd_remove(dma_rd_txn t);
    foreach (rd_fly[i]) begin
      if (rd_fly[i] == t) begin
        rd_fly.delete(i);
        return;
      end
    end
  endfunction

  // The in-flight read transactions whose extent touches the bus-aligned range [lo, hi).
  function void rd_touching(longint unsigned lo, longint unsigned hi, ref dma_rd_txn found[$]);
    found.delete();
    foreach (rd_fly[i]) if (rd_fly[i].ext_touches(lo, hi)) found.push_back(rd_fly[i]);
  endfunction

  function byte unsigned rd_byte(longint unsigned a);
    return exp.get(a);
  endfunction

  // ---- writes ------------------------------------------------------------------------------
  function bit wr_free(longint unsigned addr, int len);
    if (len == 0) return 1'b1;
    foreach (wr_fly[i]) begin
      if (wr_fly[i].len > 0 && addr < wr_fly[i].addr + longint'(wr_fly[i].len) &&
          wr_fly[i].addr < addr + longint'(len))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function void wr_add(dma_wr_txn t);
    if (t.len > 0) wr_fly.push_back(t);
  endfunction

  function void wr_remove(dma_wr_txn t);
    if (wr_last_hit == t) wr_last_hit = null;
    foreach (wr_fly[i]) begin
      if (wr_fly[i] == t) begin
        wr_fly.delete(i);
        return;
      end
    end
  endfunction

  // The in-flight write transaction holding byte address a, or null.
  function dma_wr_txn wr_find(longint unsigned a);
    if (wr_last_hit != null && wr_last_hit.holds(a)) return wr_last_hit;
    foreach (wr_fly[i]) begin
      if (wr_fly[i].holds(a)) begin
        wr_last_hit = wr_fly[i];
        return wr_fly[i];
      end
    end
    return null;
  endfunction

  // A completed write: its bytes enter the expected image.
  function void apply_write(dma_wr_txn t);
    longint unsigned a;
    for (int o = 0; o < t.len; o++) begin
      a = t.addr + longint'(o);
      exp.set(a, t.src_byte(o));
      if (dc.exists(a >> 6)) dc[a>>6][a[5:0]] = 1'b0;
    end
  endfunction

  // A write dropped by a reset: its bytes may or may not have been written.
  function void forget_write(dma_wr_txn t);
    longint unsigned a;
    for (int o = 0; o < t.len; o++) begin
      a = t.addr + longint'(o);
      if (!dc.exists(a >> 6)) dc[a>>6] = '0;
      dc[a>>6][a[5:0]] = 1'b1;
    end
  endfunction

  function bit is_dc(longint unsigned a);
    return dc.exists(a >> 6) && dc[a>>6][a[5:0]];
  endfunction

  // Reset under traffic: every in-flight transaction is dropped.
  function void on_reset();
    foreach (wr_fly[i]) forget_write(wr_fly[i]);
    wr_fly.delete();
    rd_fly.delete();
    wr_last_hit = null;
  endfunction
endclass
