// dma_rxb_model: the RX buffer behind the engine's RX buffer read port. Frames are allocated
// by the scatter agents; byte o of a frame is frame_byte(handle, generation, o). Reads are
// taken with a random rd_ready (rd_rdy_pct) and their data returns in request order,
// lat_min..lat_max cycles after the read was taken, with no ready. Checks: a read names an
// allocated frame, a beat-aligned offset and a beat that an accepted, unreleased scatter of
// that frame needs; a release names a frame with an accepted scatter carrying free, with no
// read of the frame outstanding and with every beat of every accepted scatter of the frame
// returned (the release comes after the payload was read). After a release the handle goes
// back to the pool with a new generation.
class dma_rxb_model extends dma_component;
  virtual omr_dma_rxb_if vif;
  dma_cover              cov;
  dma_rxb_frame          frames     [NUM_HANDLES];
  int                    pool       [          $];
  dma_rxb_read           pend       [          $];
  longint                last_ret;
  bit                    d_on;
  longint                cyc;

  int                    rd_rdy_pct                = 100;
  int                    lat_min                   = 2;
  int                    lat_max                   = 2;

  longint unsigned       n_reads;
  longint unsigned       n_released;

  function new(dma_cover cov);
    super.new("rxb");
    this.cov = cov;
    foreach (frames[h]) begin
      frames[h]        = new();
      frames[h].handle = h;
      pool.push_back(h);
    end
  endfunction

  static function byte unsigned frame_byte(int h, int unsigned gen, int o);
    longint unsigned x = {16'(h), 32'(gen), 16'(o)} * 64'h9E37_79B9_7F4A_7C15;
    x ^= x >> 29;
    x *= 64'h94D0_49BB_1331_11EB;
    return x[15:8] ^ x[55:48];
  endfunction

  function void set_cycle(longint c);
    cyc = c;
  endfunction

  function int n_free_handles();
    return pool.size();
  endfunction

  // Allocates a frame of size bytes; returns its handle, or -1 when none is free.
  function int alloc(int size);
    int i;
    int h;
    if (pool.size() == 0) return -1;
    i = rng.range(0, pool.size() - 1);
    h = pool[i];
    pool.delete(i);
    frames[h].gen++;
    frames[h].alloc        = 1'b1;
    frames[h].size         = size;
    frames[h].free_pending = 0;
    frames[h].reads_out    = 0;
    frames[h].frags.delete();
    return h;
  endfunction

  function void on_sc_accept(dma_sc_req t);
    dma_rxb_frame f = frames[t.handle];
    f.frags.push_back(t);
    if (t.free) f.free_pending++;
    t.beat_ret = new[t.n_src_beats()];
  endfunction

  virtual function void reset_state();
    pend.delete();
    d_on = 1'b0;
    foreach (frames[h]) begin
      if (frames[h].alloc) begin
        frames[h].alloc = 1'b0;
        frames[h].frags.delete();
        pool.push_back(h);
      end
    end
  endfunction

  virtual function bit busy();
    return pend.size() > 0;
  endfunction

  virtual function string status();
    return $sformatf("RX buffer: %0d reads pending, %0d frames allocated", pend.size(),
                     NUM_HANDLES - pool.size());
  endfunction

  virtual function void drive(bit in_reset);
    data_t       d;
    dma_rxb_read r;
    if (in_reset) begin
      vif.rd_ready = 1'b0;
      vif.d_valid  = 1'b0;
      vif.d_data   = '0;
      return;
    end
    vif.rd_ready = rng.chance(rd_rdy_pct);
    d_on         = pend.size() > 0 && pend[0].ret_cycle <= cyc;
    vif.d_valid  = d_on;
    if (d_on) begin
      r = pend[0];
      for (int i = 0; i < KEEP_W; i++) begin
        d[8*i+:8] = r.valid_frame ? frame_byte(r.handle, r.gen, r.off + i) : rng.next_byte();
      end
      vif.d_data = d;
    end else begin
      vif.d_data = rng.beat();
    end
  endfunction

  // Does an accepted, unreleased scatter of frame f need the beat at offset off?
  function bit needed(dma_rxb_frame f, int off);
    int b = off / KEEP_W;
    foreach (f.frags[i]) begin
      if (f.frags[i].len > 0 && b >= f.frags[i].first_beat() &&
          b < f.frags[i].first_beat() + f.frags[i].n_src_beats())
        return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual function void sample ();
    dma_rxb_read  r;
    dma_rxb_frame f;
    int           h;
    int           b;
    if (vif.rd_valid && vif.rd_ready) begin
      r              = new();
      r.handle       = int'(vif.rd_handle);
      r.off          = int'(vif.rd_off);
      r.accept_cycle = cyc;
      f              = frames[r.handle];
      r.gen          = f.gen;
      r.valid_frame  = f.alloc;
      void'(check(
          f.alloc,
          $sformatf(
              "RX read of frame %0d offset %0d: the frame is not allocated", r.handle, r.off)
      ));
      void'(check(
          r.off % KEEP_W == 0,
          $sformatf(
              "RX read of frame %0d offset %0d: not beat-aligned", r.handle, r.off)
      ));
      if (f.alloc) begin
        void'(check(
            needed(
                f, r.off
            ),
            $sformatf(
                "RX read of frame %0d offset %0d: no accepted scatter of the frame needs it",
                r.handle,
                r.off)
        ));
        f.reads_out++;
      end
      r.ret_cycle = cyc + longint'(rng.range(lat_min, lat_max));
      if (r.ret_cycle <= last_ret) r.ret_cycle = last_ret + 1;
      last_ret = r.ret_cycle;
      pend.push_back(r);
      n_reads++;
    end
    if (d_on) begin
      r = pend.pop_front();
      f = frames[r.handle];
      if (r.valid_frame && f.alloc && f.gen == r.gen) begin
        f.reads_out--;
        b = r.off / KEEP_W;
        foreach (f.frags[i]) begin
          if (f.frags[i].accept_cycle <= r.accept_cycle && f.frags[i].len > 0 &&
              b >= f.frags[i].first_beat() &&
              b < f.frags[i].first_beat() + f.frags[i].n_src_beats())
            f.frags[i].beat_ret[b-f.frags[i].first_beat()] = 1'b1;
        end
      end
      d_on = 1'b0;
    end
    if (vif.free_valid) begin
      h = int'(vif.free_handle);
      f = frames[h];
      n_released++;
      if (!check(
              f.alloc && f.free_pending > 0,
              $sformatf(
                  "release of frame %0d, which has no accepted scatter with free", h)
          ))
        return;
      void'(check(
          f.reads_out == 0,
          $sformatf(
              "release of frame %0d with %0d of its reads outstanding", h, f.reads_out)
      ));
      foreach (f.frags[i]) begin
        void'(check(
            f.frags[i].all_read(),
            $sformatf(
                "release of frame %0d before the payload of %s was read", h, f.frags[i].str_sc())
        ));
      end
      if (f.frags.size() == 1 && f.frags[0].len == 0) cov.hit("frame_released_zero_length_only");
      f.alloc = 1'b0;
      f.frags.delete();
      pool.push_back(h);
    end
  endfunction

  virtual function void end_check();
    foreach (frames[h]) begin
      void'(check(
          !frames[h].alloc || frames[h].free_pending == 0,
          $sformatf(
              "frame %0d: a scatter with free was accepted but the frame was never released", h)
      ));
    end
  endfunction
endclass
