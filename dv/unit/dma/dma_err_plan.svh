// dma_err_plan: where the memory model answers SLVERR or DECERR. By address range: a 4 KB
// page is an error page when a hash of its number falls under rd_page_pm / wr_page_pm per
// mille (a burst never crosses 4 KB, so a burst is wholly inside or outside an error page).
// By schedule: each burst independently with rd_burst_pm / wr_burst_pm per mille, drawn from
// the memory model's generator. A read burst with an error answers it on all its beats, only
// on its last beat, from a random beat on, or on one random beat; the data of an error beat
// is random.
class dma_err_plan;
  int          rd_page_pm;
  int          wr_page_pm;
  int          rd_burst_pm;
  int          wr_burst_pm;
  int          decerr_pct   = 30;
  int unsigned salt         = 32'h1F2E_3D4C;

  static function int unsigned hash32(longint unsigned v);
    longint unsigned x = v * 64'hD6E8_FEB8_6659_FD93;
    x ^= x >> 32;
    x *= 64'hD6E8_FEB8_6659_FD93;
    return x[63:32];
  endfunction

  function bit page_err(bit is_wr, longint unsigned a);
    int pm = is_wr ? wr_page_pm : rd_page_pm;
    if (pm == 0) return 1'b0;
    return (hash32((a >> 12) ^ (is_wr ? 64'h55 : 64'h0) ^ 64'(salt)) % 1000) < pm;
  endfunction

  function logic [1:0] err_code(dma_rng rng);
    return rng.chance(decerr_pct) ? RESP_DECERR : RESP_SLVERR;
  endfunction

  // Fills b.resp for a new burst.
  function void plan(dma_axi_burst b, dma_rng rng);
    bit err;
    int k;
    int pm = b.is_wr ? wr_burst_pm : rd_burst_pm;
    err       = page_err(b.is_wr, b.addr) || (pm > 0 && rng.chance_pm(pm));
    b.any_err = err;
    if (!err) return;
    if (b.is_wr) begin
      b.resp[0] = err_code(rng);
      return;
    end
    k = rng.range(0, b.beats - 1);
    case (rng.range(
        0, 3
    ))
      0: foreach (b.resp[i]) b.resp[i] = err_code(rng);
      1: b.resp[b.beats-1] = err_code(rng);
      2: for (int i = k; i < b.beats; i++) b.resp[i] = err_code(rng);
      default: b.resp[k] = err_code(rng);
    endcase
  endfunction
endclass
