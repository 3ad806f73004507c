// ktu_cred_model: the TX frame builder's side of the request credits, for the key unit bench.
// The key unit takes a packet's blocks when the packet's first piece is taken on the gather
// request stream, and HO_BLK blocks for each frame without payload (ho_take); the model keeps
// its own count of what the unit may still take (REQ_CREDITS less the blocks taken, plus those
// returned), fails a take beyond it, and returns each packet's blocks ret_delay cycles after its
// first piece, one return per cycle, unless hold is set (the returns then wait). ho_pulses
// frames without payload are offered (ho_want), each taken when the unit allows it (ho_room).
// Counts: first pieces taken (n_first), frames without payload taken (n_ho).
class ktu_cred_model extends omr_component;
  typedef struct {
    longint unsigned t;
    int unsigned     amt;
  } ret_t;

  vif_t              vif;
  virtual omr_clk_if core;
  int unsigned       ret_delay;
  bit                hold;
  int unsigned       ho_pulses;
  longint            count;
  longint unsigned   n_first;
  longint unsigned   n_ho;
  int unsigned       blk_of  [int];
  ret_t              due     [$];

  function new(string name, omr_component parent, vif_t vif, virtual omr_clk_if core);
    super.new(name, parent);
    this.vif  = vif;
    this.core = core;
    ret_delay = plusarg_int("cr_ret_delay", 8);
    count     = longint'(REQ_CREDITS);
  endfunction

  // The blocks of the packet that carries handle hdl on the gather client.
  function void set_blocks(int hdl, int unsigned blk);
    blk_of[hdl] = blk;
  endfunction

  // The blocks the unit may still take.
  function longint available();
    return count;
  endfunction

  virtual task run();
    vif.cr_ret_valid <= 1'b0;
    vif.cr_ret_amt   <= '0;
    vif.ho_want      <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) begin
        count = longint'(REQ_CREDITS);
        due.delete();
        vif.cr_ret_valid <= 1'b0;
        vif.ho_want      <= 1'b0;
        continue;
      end
      // The unit's takes and the returns of the cycle that ended.
      if (vif.out_valid[CL_GAT] === 1'b1 && vif.out_ready[CL_GAT] && vif.out_first[CL_GAT]) begin
        int          h = int'(vif.out_tag[CL_GAT][`OMR_TXH_W-1:0]);
        int unsigned b = blk_of.exists(h) ? blk_of[h] : 0;
        if (!blk_of.exists(h)) error($sformatf("first piece of handle %0d, no packet known", h));
        count -= longint'(b);
        n_first++;
        if (count < 0) begin
          error($sformatf("first piece of handle %0d took %0d blocks beyond the credits", h, b));
        end
        if (b != 0) due.push_back('{core.cycle + longint'(ret_delay), b});
      end
      if (vif.ho_take === 1'b1) begin
        count -= longint'(HO_BLK);
        n_ho++;
        if (count < 0) error("a frame without payload took blocks beyond the credits");
        due.push_back('{core.cycle + longint'(ret_delay), HO_BLK});
        if (ho_pulses > 0) ho_pulses--;
      end
      if (vif.cr_ret_valid) count += longint'(vif.cr_ret_amt);
      // Next cycle's return and frame without payload.
      if (!hold && due.size() != 0 && due[0].t <= core.cycle) begin
        ret_t r = due.pop_front();
        vif.cr_ret_valid <= 1'b1;
        vif.cr_ret_amt   <= 10'(r.amt);
      end else begin
        vif.cr_ret_valid <= 1'b0;
      end
      vif.ho_want <= (ho_pulses > 0);
    end
  endtask
endclass
