// Unit test of omr_resp_rrg (responder read-response generator), from the Responder chapter,
// section Read requests (Generator, Access check, Window). Written with the design, so it is
// not an independent test: its purpose is stimulus for the bound checker
// omr_resp_rrg_chk and the common cells' checkers (the refusal queue's valid/ready rule among
// them), with the bench's own checks of the refusal and abandon paths. Models: a table (8
// entries, one per queue, each refilled with a new Read of 1 to 30 packets at MTU 256 and a
// new rkey when its job is done; one job per queue at a time, sometimes a replay from an
// offset, sometimes marked abandoned, sometimes abandoned by a pulse while in service), the TX
// frame builder (a pool of 64 response frame handles and the response credits, returned a
// random time after a frame's payload has passed), and the key unit (requests taken at random
// readiness, their pieces on the gather response stream in request order after 4 to 30 cycles;
// a request is refused once its rkey was invalidated: one Read in four has its key invalidated
// at a random time after its job starts). Checked here:
//   - each NAK access names a refused packet of its queue, and every Read with a refused
//     packet has a NAK access naming its first refused PSN or an earlier PSN of its queue (a
//     NAK names the first PSN that failed), but for the refusals counted as lost (event
//     ev_acc_lost);
//   - a job in service issues no packet two cycles or more after a refusal of a packet of its
//     entry reached the generator, or after an abandon pulse for its entry; a job offered
//     abandoned issues nothing; every job is reported done or put back;
//   - at the end every job is done, every handle and credit is back.
module omr_resp_rrg_tb;
  localparam int QID_W = 4;
  localparam int IW = 4;
  localparam int BW = 339 + QID_W;
  localparam int NE = 8;
  localparam int CREDITS = 128;
  localparam int NHDL = 64;
  localparam int READS = 3000;
  localparam int MAX_CYCLES = 3000000;
  localparam int HD_W = `OMR_HD_W;

  `include "unit/common/omr_unit_tb.svh"

  logic                   clk = 1'b0;
  logic                   rst;
  logic                   s_job_valid;
  logic                   s_job_ready;
  logic [         IW-1:0] s_job_idx;
  logic [           23:0] s_job_off;
  logic                   s_job_stale;
  logic                   s_abn_valid;
  logic [         IW-1:0] s_abn_idx;
  logic                   rd_en;
  logic [         IW-1:0] rd_idx;
  logic [         BW-1:0] rd_data;
  logic                   m_rot_valid;
  logic                   m_rot_ready;
  logic [         IW-1:0] m_rot_idx;
  logic [           23:0] m_rot_off;
  logic                   m_dn_valid;
  logic                   m_dn_ready;
  logic [         IW-1:0] m_dn_idx;
  logic [      QID_W-1:0] m_dn_qid;
  logic                   m_dn_rf;
  logic                   m_rrd_valid;
  logic                   m_rrd_ready;
  logic [      QID_W-1:0] m_rrd_qid;
  logic [  `OMR_PD_W-1:0] m_rrd_pd;
  logic [ `OMR_KEY_W-1:0] m_rrd_key;
  logic [  `OMR_VA_W-1:0] m_rrd_va;
  logic [`OMR_FLEN_W-1:0] m_rrd_len;
  logic [ `OMR_TXH_W-1:0] m_rrd_hdl;
  logic                   m_rsphd_valid;
  logic                   m_rsphd_ready;
  logic [       HD_W-1:0] m_rsphd_desc;
  logic [ `OMR_TXH_W-1:0] m_rsphd_hdl;
  logic                   s_hdl_valid;
  logic                   s_hdl_ready;
  logic [ `OMR_TXH_W-1:0] s_hdl;
  logic                   s_rspcr_valid;
  logic [            9:0] s_rspcr_amt;
  logic                   s_gmon_valid;
  logic                   s_gmon_last;
  logic                   s_gmon_err;
  logic [ `OMR_TXH_W-1:0] s_gmon_hdl;
  logic                   ev_pkt;
  logic                   ev_nak_acc;
  logic                   ev_acc_lost;

  omr_resp_rrg #(
      .QID_W  (QID_W),
      .IW     (IW),
      .MAX_MTU(4096),
      .CREDITS(CREDITS)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_job_valid  (s_job_valid),
      .s_job_ready  (s_job_ready),
      .s_job_idx    (s_job_idx),
      .s_job_off    (s_job_off),
      .s_job_rf     (1'b0),
      .s_job_stale  (s_job_stale),
      .s_abn_valid  (s_abn_valid),
      .s_abn_idx    (s_abn_idx),
      .rd_en        (rd_en),
      .rd_idx       (rd_idx),
      .rd_data      (rd_data),
      .rd_rfd       (48'd0),
      .m_rot_valid  (m_rot_valid),
      .m_rot_ready  (m_rot_ready),
      .m_rot_idx    (m_rot_idx),
      .m_rot_off    (m_rot_off),
      .m_dn_valid   (m_dn_valid),
      .m_dn_ready   (m_dn_ready),
      .m_dn_idx     (m_dn_idx),
      .m_dn_qid     (m_dn_qid),
      .m_dn_rf      (m_dn_rf),
      .m_rrd_valid  (m_rrd_valid),
      .m_rrd_ready  (m_rrd_ready),
      .m_rrd_qid    (m_rrd_qid),
      .m_rrd_pd     (m_rrd_pd),
      .m_rrd_key    (m_rrd_key),
      .m_rrd_va     (m_rrd_va),
      .m_rrd_len    (m_rrd_len),
      .m_rrd_hdl    (m_rrd_hdl),
      .m_rsphd_valid(m_rsphd_valid),
      .m_rsphd_ready(m_rsphd_ready),
      .m_rsphd_desc (m_rsphd_desc),
      .m_rsphd_hdl  (m_rsphd_hdl),
      .s_hdl_valid  (s_hdl_valid),
      .s_hdl_ready  (s_hdl_ready),
      .s_hdl        (s_hdl),
      .s_rspcr_valid(s_rspcr_valid),
      .s_rspcr_amt  (s_rspcr_amt),
      .s_gmon_valid (s_gmon_valid),
      .s_gmon_last  (s_gmon_last),
      .s_gmon_err   (s_gmon_err),
      .s_gmon_hdl   (s_gmon_hdl),
      .ev_pkt       (ev_pkt),
      .ev_nak_acc   (ev_nak_acc),
      .ev_acc_lost  (ev_acc_lost)
  );

  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ----------------------------------------------------------------------------------------
  // Table model: entry e belongs to queue e; its Read (rkey unique per fill).
  // ----------------------------------------------------------------------------------------
  int unsigned     e_first       [NE];
  int unsigned     e_npsn        [NE];
  int unsigned     e_rkey        [NE];
  int unsigned     next_psn      [NE];
  int unsigned     next_rkey = 1;
  // Per rkey: the key's invalidation time (0: never), the first refused PSN, its queue.
  longint unsigned inval_at      [int unsigned];
  int unsigned     first_ref     [int unsigned];
  int unsigned     ref_q         [int unsigned];
  bit              naked_q       [int unsigned] [int unsigned];
  bit              refused_q     [int unsigned] [int unsigned];
  int unsigned     n_reads = 0;
  int unsigned     n_lost = 0;
  int unsigned     n_nak = 0;
  int unsigned     n_stale = 0;
  int unsigned     n_abn = 0;

  function automatic logic [BW-1:0] row(int unsigned e);
    logic [BW-1:0] r = '0;
    r[0+:144]     = 144'(e);
    r[144+:24]    = 24'(e);
    r[168+:3]     = 3'd0;
    r[171+:16]    = 16'd7;
    r[187+:32]    = 32'(e_npsn[e] * 256 - 7);
    r[219+:32]    = 32'(e_rkey[e]);
    r[251+:64]    = 64'(e) << 32;
    r[315+:24]    = 24'(e_first[e]);
    r[339+:QID_W] = QID_W'(e);
    return r;
  endfunction

  task automatic fill(int unsigned e);
    e_first[e]          = next_psn[e];
    e_npsn[e]           = tb_chance(20) ? 1 : tb_range(2, 30);
    next_psn[e]         = (next_psn[e] + e_npsn[e]) & 32'h00ff_ffff;
    e_rkey[e]           = next_rkey++;
    inval_at[e_rkey[e]] = 0;
    n_reads++;
  endtask

  always @(posedge clk) rd_data <= row(32'(rd_idx));

  // Jobs: one per queue, offered in a list; the job word carries its entry, offset and flag.
  typedef struct {
    int unsigned e;
    int unsigned off;
    bit          stale;
  } job_t;
  job_t        jobs           [ $];
  bit          busy           [NE];
  int unsigned n_done = 0;
  int unsigned n_taken = 0;
  bit          feed_on = 1'b0;

  assign s_job_valid = jobs.size() != 0;
  assign s_job_idx   = (jobs.size() != 0) ? IW'(jobs[0].e) : '0;
  assign s_job_off   = (jobs.size() != 0) ? 24'(jobs[0].off) : '0;
  assign s_job_stale = (jobs.size() != 0) ? jobs[0].stale : 1'b0;

  // The job in service: its entry, whether it was offered abandoned, and the cycle from which
  // it may issue no packet (a refusal or an abandon pulse seen).
  bit              live = 1'b0;
  int unsigned     live_e;
  bit              live_stale;
  int unsigned     live_inst = 0;
  longint unsigned stop_at;

  always @(posedge clk) begin
    if (rst) begin
      m_rot_ready <= 1'b0;
      m_dn_ready  <= 1'b0;
      s_abn_valid <= 1'b0;
    end else begin
      m_rot_ready <= tb_chance(70);
      m_dn_ready  <= tb_chance(70);
      s_abn_valid <= 1'b0;
      if (s_job_valid && s_job_ready) begin
        live       = 1'b1;
        live_e     = jobs[0].e;
        live_stale = jobs[0].stale;
        live_inst++;
        stop_at = live_stale ? cycle : 64'hffff_ffff_ffff_ffff;
        n_stale += int'(live_stale);
        n_taken++;
        // One Read in four has its key invalidated a while after its job starts.
        if (!live_stale && inval_at[e_rkey[live_e]] == 0 && tb_chance(25))
          inval_at[e_rkey[live_e]] = cycle + 64'(tb_range(0, 60));
        void'(jobs.pop_front());
      end else if (jobs.size() > 1 && tb_chance(20)) begin
        jobs.push_back(jobs.pop_front());
      end
      // Now and then the table abandons the job in service (its entry recycled).
      if (live && !live_stale && stop_at == 64'hffff_ffff_ffff_ffff && tb_chance(1)) begin
        s_abn_valid <= 1'b1;
        s_abn_idx   <= IW'(live_e);
        stop_at = cycle + 2;
        n_abn++;
      end
      if (m_rot_valid && m_rot_ready) begin
        live = 1'b0;
        jobs.push_back('{e: 32'(m_rot_idx), off: 32'(m_rot_off), stale: 1'b0});
      end
      if (m_dn_valid && m_dn_ready) begin
        automatic int unsigned e = 32'(m_dn_idx);
        live = 1'b0;
        n_done++;
        if (int'(m_dn_qid) != int'(e))
          tb_fail($sformatf("done of entry %0d names queue %0d", e, m_dn_qid));
        busy[e] = 1'b0;
      end
      // Idle queues get a new job: a new Read (refill), a replay, or an abandoned job.
      if (feed_on)
        for (int e = 0; e < NE; e++)
        if (!busy[e] && tb_chance(10)) begin
          automatic int unsigned k = tb_range(0, 99);
          busy[e] = 1'b1;
          if (k < 60) begin
            fill(e);
            jobs.push_back('{e: e, off: 0, stale: 1'b0});
          end else if (k < 90) begin
            jobs.push_back('{e: e, off: tb_range(0, e_npsn[e] - 1), stale: 1'b0});
          end else begin
            jobs.push_back('{e: e, off: 0, stale: 1'b1});
          end
        end
    end
  end

  // Packets issued: a packet of the job in service after its stop is a failure.
  typedef struct {
    int unsigned e;
    int unsigned psn;
    int unsigned rkey;
    int unsigned len;
    int unsigned inst;
    bit          ended;
  } pkt_t;
  pkt_t pk[NHDL];

  always @(posedge clk) begin
    if (!rst && u_dut.iss_go) begin
      automatic int unsigned h = 32'(s_hdl);
      if (!live || int'(u_dut.j_idx_reg) != int'(live_e))
        tb_fail("packet issued with no job in service");
      if (cycle >= stop_at)
        tb_fail($sformatf("packet of entry %0d issued after its job was stopped", live_e));
      pk[h] = '{
          e: live_e,
          psn: 32'(u_dut.p_psn_reg),
          rkey: 32'(u_dut.j_rkey_reg),
          len: 32'(u_dut.p_len_reg),
          inst: live_inst,
          ended: 1'b0
      };
    end
  end

  // ----------------------------------------------------------------------------------------
  // Key unit: requests in order, pieces after 4 to 30 cycles, refused once the key is invalid.
  // ----------------------------------------------------------------------------------------
  typedef struct {
    int unsigned     h;
    bit              err;
    longint unsigned t;
  } piece_t;
  piece_t          kq         [$];
  longint unsigned last_t = 0;

  always @(posedge clk) begin
    if (rst) begin
      m_rrd_ready  <= 1'b0;
      s_gmon_valid <= 1'b0;
    end else begin
      m_rrd_ready  <= tb_chance(80);
      s_gmon_valid <= 1'b0;
      if (m_rrd_valid && m_rrd_ready) begin
        automatic int unsigned     h = 32'(m_rrd_hdl);
        automatic int unsigned     rk = 32'(m_rrd_key);
        automatic bit              err = inval_at[rk] != 0 && cycle >= inval_at[rk];
        automatic longint unsigned t = cycle + 64'(tb_range(4, 30));
        if (t <= last_t) t = last_t + 1;
        last_t = t;
        kq.push_back('{h: h, err: err, t: t});
        if (err) refused_q[pk[h].e][pk[h].psn] = 1'b1;
        if (err && !first_ref.exists(rk)) begin
          first_ref[rk] = pk[h].psn;
          ref_q[rk]     = pk[h].e;
        end
      end
      if (kq.size() != 0 && kq[0].t <= cycle) begin
        automatic piece_t p = kq.pop_front();
        s_gmon_valid <= 1'b1;
        s_gmon_last  <= 1'b1;
        s_gmon_err   <= p.err;
        s_gmon_hdl   <= `OMR_TXH_W'(p.h);
        pk[p.h].ended = 1'b1;
        // A refusal of a packet of the entry in service stops its job two cycles later at the
        // latest.
        if (p.err && live && pk[p.h].e == live_e && stop_at > cycle + 3) stop_at = cycle + 3;
      end
    end
  end

  // ----------------------------------------------------------------------------------------
  // TX frame builder: handles and credits, returned a while after the frame's payload passed.
  // ----------------------------------------------------------------------------------------
  int unsigned pool[$];
  typedef struct {
    int unsigned     h;
    int unsigned     cr;
    bit              nak;
    longint unsigned t;
  } frame_t;
  frame_t      held       [$];
  int unsigned cr_out = 0;

  assign s_hdl_valid = pool.size() != 0;
  assign s_hdl       = (pool.size() != 0) ? `OMR_TXH_W'(pool[0]) : '0;

  always @(posedge clk) begin
    if (rst) begin
      pool.delete();
      for (int h = 0; h < NHDL; h++) pool.push_back(h);
      m_rsphd_ready <= 1'b0;
      s_rspcr_valid <= 1'b0;
    end else begin
      m_rsphd_ready <= tb_chance(80);
      s_rspcr_valid <= 1'b0;
      if (s_hdl_valid && s_hdl_ready) void'(pool.pop_front());
      if (m_rsphd_valid && m_rsphd_ready) begin
        automatic logic [HD_W-1:0] d = m_rsphd_desc;
        automatic int unsigned opc = 32'(d[8*`OMR_TH_OPCODE+:8]);
        automatic
        int unsigned
        psn = 32'({
          d[8*`OMR_TH_PSN+:8], d[8*(`OMR_TH_PSN+1)+:8], d[8*(`OMR_TH_PSN+2)+:8]
        });
        automatic int unsigned q = 32'(d[`OMR_HD_QID+:QID_W]);
        automatic int unsigned len = 32'(d[`OMR_HD_PAYLEN+:13]);
        automatic bit nak = (opc == 32'(`OMR_OPC_ACK));
        if (nak) begin
          if (d[8*`OMR_TH_SYNDROME+:8] != `OMR_SYN_NAK_ACC) tb_fail("NAK other than NAK access");
          n_nak++;
          if (!(refused_q.exists(q) && refused_q[q].exists(psn)))
            tb_fail($sformatf("NAK access of queue %0d PSN 0x%06h: no such packet refused", q, psn
                    ));
          naked_q[q][psn] = 1'b1;
        end
        cr_out += (82 + len + 63) / 64;
        held.push_back('{h: 32'(m_rsphd_hdl), cr: (82 + len + 63) / 64, nak: nak,
                       t: cycle + 64'(tb_range(5, 50))});
      end
      // Egress: a response frame after its payload passed, in order of the class.
      if (held.size() != 0 && held[0].t <= cycle && (held[0].nak || pk[held[0].h].ended)) begin
        automatic frame_t f = held.pop_front();
        pk[f.h].ended = 1'b0;
        pool.push_back(f.h);
        s_rspcr_valid <= 1'b1;
        s_rspcr_amt   <= 10'(f.cr);
        cr_out -= f.cr;
      end
    end
  end

  always @(posedge clk) if (!rst) n_lost += int'(ev_acc_lost);

  // ----------------------------------------------------------------------------------------
  // Test
  // ----------------------------------------------------------------------------------------
  initial begin
    int unsigned missed;
    int unsigned n_ref;
    tb_init_seed();
    missed = 0;
    n_ref  = 0;
    rst    = 1'b1;
    for (int e = 0; e < NE; e++) begin
      next_psn[e] = tb_range(0, 32'h00ff_ffff);
      fill(e);
      busy[e] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    feed_on = 1'b1;
    while (n_reads < READS) @(posedge clk);
    feed_on = 1'b0;
    repeat (50000) begin
      @(posedge clk);
      if (jobs.size() == 0 && !live && busy ==
          '{default: 1'b0}
          && held.size() == 0 && kq.size() == 0 && !m_rsphd_valid)
        break;
    end
    repeat (20) @(posedge clk);
    if (jobs.size() != 0 || busy != '{default: 1'b0}) tb_fail("jobs left at the end");
    if (pool.size() != NHDL || cr_out != 0)
      tb_fail($sformatf("%0d handles and %0d credits not returned", NHDL - pool.size(), cr_out));
    foreach (first_ref[rk]) begin
      automatic bit ok = 1'b0;
      n_ref++;
      if (naked_q.exists(ref_q[rk]))
        foreach (naked_q[ref_q[rk]][np])
        if (((first_ref[rk] - np) & 32'h00ff_ffff) < 32'h0080_0000) ok = 1'b1;
      if (!ok) missed++;
    end
    $display("Reads %0d, jobs taken %0d (offered abandoned %0d), abandon pulses %0d", n_reads,
             n_taken, n_stale, n_abn);
    $display("refused Reads %0d, NAK access %0d, first refused PSN not NAKed %0d, lost %0d", n_ref,
             n_nak, missed, n_lost);
    if (missed > n_lost)
      tb_fail("a refused Read without a NAK access naming its first refused PSN");
    if (n_ref == 0 || n_stale == 0 || n_abn == 0) tb_fail("the bench missed a case");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    tb_fail($sformatf("cycle watchdog: %0d cycles, Reads %0d", MAX_CYCLES, n_reads));
  end
endmodule
