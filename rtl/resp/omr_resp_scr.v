// omr_resp_scr: responder scatter stage. Pairs the key unit's placement results (rplr, in
//   request order) with the engine's request-info entries (ri, same order) and issues one DMA
//   scatter per 4 KB piece: the piece's physical address and length, the payload's frame and
//   offset in the RX buffer (the request's frame offset plus the bytes of the request already
//   placed), and free on the packet's last piece. A packet ends at its last ri entry: a frame
//   still held is released by a zero-length scatter with free when earlier scatters of the
//   frame may still read it (the DMA engine keeps scatter order), else on m_free; a packet
//   whose CQE needs a scatter sequence number and that placed nothing issues a zero-length
//   scatter for it. Its result (last sequence number, failure, suppression) goes to the tail.
// Failures: a key-unit error (key, PD, bounds, rights, walk; check-only entries, a Read's
//   access check, are never scattered) fails the packet: its later pieces are not placed and
//   the forwarding entry is marked failed, so every later packet of the queue still in the
//   responder is suppressed (never an RQ flush). NAK access for REM_ACC, NAK operational else.
// Scatter completions: an error is looked up (tag to queue RAM) and reported as
//   OMR_ERR_AXI_SCATTER once per failing one; the DMA engine's bound of four unacknowledged
//   keeps the four-entry report FIFO from filling (asserted), so it has no drop path.
// Latency: a piece is scattered in the cycle it and its ri entry are at their FIFO heads.
// Handshakes: s_rplr without ready (the engine reserved RPLR_D entries by credits, returned
//   here as entries are consumed); s_ri push interface; m_scr, m_free, m_cerr valid/ready;
//   m_dn push interface into the tail's FIFO.
`include "omr_defs.vh"

module omr_resp_scr #(
    parameter integer QID_W  = 15,
    parameter integer RXH_W  = 8,
    parameter integer FE_N   = 32,
    parameter integer RPLR_D = 8
) (
    input  wire                    clk,              // clock
    input  wire                    rst,              // synchronous reset, active high
    // request info from the engine
    input  wire                    s_ri_push,        // entry written
    output wire                    s_ri_ready,       // FIFO has space
    input  wire                    s_ri_no_req,      // no placement request behind it
    input  wire                    s_ri_last,        // last entry of its packet
    input  wire                    s_ri_has_frame,   // the packet has a frame
    input  wire                    s_ri_need_seq,    // a CQE needs a sequence number
    input  wire [       RXH_W-1:0] s_ri_handle,      // frame
    input  wire [ `OMR_FLEN_W-1:0] s_ri_off,         // frame offset of the request's bytes
    input  wire [$clog2(FE_N)-1:0] s_ri_fe,          // forwarding entry
    input  wire [       QID_W-1:0] s_ri_qid,         // queue
    input  wire                    s_ri_fail,        // failed in the engine
    input  wire                    s_ri_chk,         // check only: scatter nothing
    input  wire [             7:0] s_ri_fail_syn,    // NAK syndrome
    input  wire [             7:0] s_ri_fail_code,   // error code
    // placement results from the key unit (no ready)
    input  wire                    s_rplr_valid,     // piece
    input  wire [  `OMR_TAG_W-1:0] s_rplr_tag,       // request tag
    input  wire [ `OMR_ADDR_W-1:0] s_rplr_addr,      // physical address
    input  wire [ `OMR_FLEN_W-1:0] s_rplr_len,       // bytes
    input  wire                    s_rplr_last,      // last piece of the request
    input  wire                    s_rplr_err,       // check or walk failed
    input  wire [  `OMR_ERR_W-1:0] s_rplr_syn,       // its OMR_ERR_* code
    // credits back to the engine (no ready)
    output wire                    crd_give,         // entries consumed
    output wire [             1:0] crd_amt,          // amount
    // forwarding table
    output wire [$clog2(FE_N)-1:0] scr_idx,          // entry of the ri head
    input  wire                    scr_fail,         // queue failed
    output wire                    scr_set_fail,     // mark it failed
    // DMA scatter client
    output wire                    m_scr_valid,      // scatter request
    input  wire                    m_scr_ready,      // taken
    output wire [ `OMR_ADDR_W-1:0] m_scr_addr,       // destination
    output wire [ `OMR_FLEN_W-1:0] m_scr_len,        // bytes (0: nothing written)
    output wire [       RXH_W-1:0] m_scr_handle,     // source frame
    output wire [ `OMR_FLEN_W-1:0] m_scr_off,        // source offset in the frame
    output wire                    m_scr_free,       // free the frame after this read
    output wire [  `OMR_TAG_W-1:0] m_scr_tag,        // tag
    input  wire [  `OMR_SEQ_W-1:0] s_scr_seq,        // sequence number of the taken request
    input  wire                    s_scr_cpl_valid,  // write responses of a request (no ready)
    input  wire [  `OMR_TAG_W-1:0] s_scr_cpl_tag,    // its tag
    input  wire                    s_scr_cpl_err,    // SLVERR or DECERR
    // frame release to the RX parser
    output wire                    m_free_valid,     // release
    input  wire                    m_free_ready,     // taken
    output wire [       RXH_W-1:0] m_free_handle,    // frame
    // packet results to the tail (push into its FIFO while it has space)
    output wire                    m_dn_push,        // result written
    input  wire                    m_dn_ready,       // FIFO has space
    output wire [  `OMR_SEQ_W-1:0] m_dn_seq,         // last scatter sequence number
    output wire                    m_dn_fail,        // the packet failed
    output wire [             7:0] m_dn_fail_syn,    // NAK syndrome
    output wire [             7:0] m_dn_fail_code,   // error code
    output wire                    m_dn_supp,        // suppressed: its queue failed earlier
    // scatter completion errors to the tail
    output wire                    m_cerr_valid,     // report
    input  wire                    m_cerr_ready,     // taken
    output wire [       QID_W-1:0] m_cerr_qid,       // queue
    // events
    output wire                    ev_piece,         // piece scattered
    output wire                    ev_zls,           // zero-length scatter
    output wire                    ev_free,          // frame freed without placement
    output wire                    ev_key_err,       // key unit refused a piece
    output wire                    ev_cpl_err        // scatter write error
);

  localparam integer FE_W = $clog2(FE_N);
  localparam integer RI_W = 5 + RXH_W + 13 + FE_W + QID_W + 1 + 16;
  localparam integer RP_W = 48 + 13 + 1 + 1 + 8;
  localparam integer OUT_MAX = 256;
  localparam integer OUT_W = 9;

  generate
    if (RPLR_D < 2) begin : g_bad_rplr
      $error("omr_resp_scr: RPLR_D must be at least 2");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Input FIFOs
  // ------------------------------------------------------------------------------------------
  wire            ri_v;
  wire            ri_pop;
  wire [RI_W-1:0] ri;
  wire            rp_v;
  wire            rp_pop;
  wire [RP_W-1:0] rp;

  /* verilator lint_off PINCONNECTEMPTY */
  // FIFO counts are not needed; the rplr FIFO's s_ready is covered by the engine's credits.
  omr_sync_fifo #(
      .WIDTH(RI_W),
      .DEPTH(8)
  ) u_riq (
      .clk(clk),
      .rst(rst),
      .s_valid(s_ri_push),
      .s_ready(s_ri_ready),
      .s_data({
        s_ri_chk,
        s_ri_no_req,
        s_ri_last,
        s_ri_has_frame,
        s_ri_need_seq,
        s_ri_handle,
        s_ri_off,
        s_ri_fe,
        s_ri_qid,
        s_ri_fail,
        s_ri_fail_syn,
        s_ri_fail_code
      }),
      .m_valid(ri_v),
      .m_ready(ri_pop),
      .m_data(ri),
      .count()
  );

  omr_sync_fifo #(
      .WIDTH(RP_W),
      .DEPTH(RPLR_D)
  ) u_rplrq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rplr_valid),
      .s_ready(),
      .s_data ({s_rplr_addr, s_rplr_len, s_rplr_last, s_rplr_err, s_rplr_syn}),
      .m_valid(rp_v),
      .m_ready(rp_pop),
      .m_data (rp),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off UNUSEDSIGNAL */
  // Results return in request order, so the request tag is not needed to match them.
  wire unused_rplr;
  assign unused_rplr = &{1'b0, s_rplr_tag};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer I_FCODE = 0;
  localparam integer I_FSYN = 8;
  localparam integer I_FAIL = 16;
  localparam integer I_QID = 17;
  localparam integer I_FE = I_QID + QID_W;
  localparam integer I_OFF = I_FE + FE_W;
  localparam integer I_HANDLE = I_OFF + 13;
  localparam integer I_NSEQ = I_HANDLE + RXH_W;
  localparam integer I_FRAME = I_NSEQ + 1;
  localparam integer I_LAST = I_FRAME + 1;
  localparam integer I_NOREQ = I_LAST + 1;
  localparam integer I_CHK = I_NOREQ + 1;

  wire ri_no_req = ri[I_NOREQ];
  wire ri_chk = ri[I_CHK];
  wire ri_last = ri[I_LAST];
  wire ri_frame = ri[I_FRAME];
  wire ri_nseq = ri[I_NSEQ];
  wire [RXH_W-1:0] ri_handle = ri[I_HANDLE+:RXH_W];
  wire [12:0] ri_off = ri[I_OFF+:13];
  wire [FE_W-1:0] ri_fe = ri[I_FE+:FE_W];
  wire [QID_W-1:0] ri_qid = ri[I_QID+:QID_W];
  wire ri_fail = ri[I_FAIL];
  wire [7:0] ri_fsyn = ri[I_FSYN+:8];
  wire [7:0] ri_fcode = ri[I_FCODE+:8];

  wire [47:0] rp_addr = rp[23+:48];
  wire [12:0] rp_len = rp[10+:13];
  wire rp_last = rp[9];
  wire rp_err = rp[8];
  wire [7:0] rp_syn = rp[0+:8];

  // ------------------------------------------------------------------------------------------
  // Packet state
  // ------------------------------------------------------------------------------------------
  reg open_reg;  // the packet at the ri head has started
  reg end_reg;  // its last entry is consumed: release and report
  reg supp_reg;  // the queue had failed when the packet started
  reg pfail_reg;  // a piece of the packet failed
  reg [7:0] psyn_reg;
  reg [7:0] pcode_reg;
  reg any_reg;  // a scatter of the packet was issued
  reg freed_reg;  // its frame was freed by a scatter
  reg [15:0] seq_reg;  // last scatter sequence number of the packet
  reg [12:0] poff_reg;  // bytes of the current request already consumed
  reg rfirst_reg;  // the next result is its request's first
  reg [OUT_W-1:0] out_reg;  // scatters without their completion
  reg [OUT_W-1:0] out_next;
  reg [7:0] tag_reg;

  // Only an RQ flush's entries carry no frame (classify gives every packet one). A flush is
  // never suppressed: it follows its queue's failure by design, and when packets of the queue
  // were still in the unit at its classification it shares their failed forwarding entry; its
  // CQEs and RQ_CI commit must still reach the tail.
  wire ri_flush = !ri_frame;
  wire supp_new = scr_fail && !ri_flush;
  wire supp_now = open_reg ? supp_reg : supp_new;
  wire out_ok = (out_reg != OUT_MAX[OUT_W-1:0]);

  // Running a request entry
  wire run_req = !end_reg && ri_v && !ri_no_req && rp_v;
  wire piece_drop = supp_now || pfail_reg || rp_err || ri_chk;
  wire piece_scr = run_req && !piece_drop && out_ok;
  wire piece_take = run_req && (piece_drop || m_scr_ready) && (piece_drop || out_ok);
  // A no-request entry ends its packet at once.
  wire run_noreq = !end_reg && ri_v && ri_no_req;

  // Ending the packet
  wire fail_f = pfail_reg || (ri_fail && !supp_reg);
  wire need_rel = ri_frame && !freed_reg;
  wire need_seq = ri_nseq && !any_reg && !supp_reg && !fail_f;
  wire zls = end_reg && ((need_rel && any_reg) || need_seq);
  wire mfree = end_reg && need_rel && !((need_rel && any_reg) || need_seq);
  wire            end_go = end_reg && ri_v && m_dn_ready && (!zls || (m_scr_ready && out_ok)) &&
      (!mfree || m_free_ready);

  wire scr_go = (piece_scr && m_scr_ready) || (end_go && zls);

  assign rp_pop = piece_take;
  assign ri_pop = (piece_take && rp_last && !ri_last) || end_go;

  always @(posedge clk) begin
    if (rst) begin
      open_reg   <= 1'b0;
      end_reg    <= 1'b0;
      pfail_reg  <= 1'b0;
      any_reg    <= 1'b0;
      freed_reg  <= 1'b0;
      poff_reg   <= 13'd0;
      rfirst_reg <= 1'b1;
    end else begin
      if (end_go) begin
        open_reg  <= 1'b0;
        end_reg   <= 1'b0;
        pfail_reg <= 1'b0;
        any_reg   <= 1'b0;
        freed_reg <= 1'b0;
      end else if (piece_take) begin
        open_reg   <= 1'b1;
        poff_reg   <= rp_last ? 13'd0 : (poff_reg + rp_len);
        rfirst_reg <= rp_last;
        if (rp_err && !supp_now && !pfail_reg) begin
          pfail_reg <= 1'b1;
        end
        if (piece_scr && m_scr_ready) begin
          any_reg   <= 1'b1;
          freed_reg <= ri_last && rp_last;
        end
        if (rp_last && ri_last) begin
          end_reg <= 1'b1;
        end
      end else if (run_noreq) begin
        open_reg <= 1'b1;
        end_reg  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!open_reg && (piece_take || run_noreq)) begin
      supp_reg <= supp_new;
    end
    if (piece_take && rp_err && !supp_now && !pfail_reg) begin
      psyn_reg  <= (rp_syn == `OMR_ERR_REM_ACC) ? `OMR_SYN_NAK_ACC : `OMR_SYN_NAK_OP;
      pcode_reg <= rp_syn;
    end
    if (scr_go) begin
      seq_reg <= s_scr_seq;
    end
  end

  // Credits: one per result consumed, one more when a request turns out to have one piece.
  assign crd_give = piece_take;
  assign crd_amt = (rp_last && rfirst_reg) ? 2'd2 : 2'd1;

  // ------------------------------------------------------------------------------------------
  // Scatter request
  // ------------------------------------------------------------------------------------------
  assign m_scr_valid  = piece_scr || (zls && ri_v && m_dn_ready && out_ok &&
                                      (!mfree || m_free_ready));
  assign m_scr_addr = end_reg ? {`OMR_ADDR_W{1'b0}} : rp_addr;
  assign m_scr_len = end_reg ? 13'd0 : rp_len;
  assign m_scr_handle = ri_handle;
  assign m_scr_off = end_reg ? ri_off : (ri_off + poff_reg);
  assign m_scr_free = end_reg ? need_rel : (ri_last && rp_last);
  assign m_scr_tag = tag_reg;

  assign m_free_valid = mfree && ri_v && m_dn_ready;
  assign m_free_handle = ri_handle;

  // Failed-queue mark and result
  assign scr_idx = ri_fe;
  assign scr_set_fail = end_go && fail_f && !supp_reg;
  assign m_dn_push = end_go;
  assign m_dn_seq = zls ? s_scr_seq : seq_reg;
  assign m_dn_fail = fail_f;
  assign m_dn_fail_syn = pfail_reg ? psyn_reg : ri_fsyn;
  assign m_dn_fail_code = pfail_reg ? pcode_reg : ri_fcode;
  assign m_dn_supp = supp_reg;

  // ------------------------------------------------------------------------------------------
  // Outstanding scatters, tags and the completion-error path
  // ------------------------------------------------------------------------------------------
  always @* begin
    out_next = out_reg;
    if (scr_go && !s_scr_cpl_valid) begin
      out_next = out_reg + 1'b1;
    end else if (s_scr_cpl_valid && !scr_go) begin
      out_next = out_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_reg <= {OUT_W{1'b0}};
      tag_reg <= 8'd0;
    end else begin
      out_reg <= out_next;
      if (scr_go) begin
        tag_reg <= tag_reg + 8'd1;
      end
    end
  end

  wire [QID_W-1:0] cpl_qid;
  reg              cpl_err_d_reg;

  // Tag to queue. A tag is reused only after 256 later scatters, and at most 256 are
  // outstanding, so the entry read at a completion is that scatter's.
  omr_ram_1r1w #(
      .WIDTH(QID_W),
      .DEPTH(OUT_MAX)
  ) u_tag_qid (
      .clk    (clk),
      .wr_en  (scr_go),
      .wr_mask(1'b1),
      .wr_addr(tag_reg),
      .wr_data(ri_qid),
      .rd_en  (s_scr_cpl_valid),
      .rd_addr(s_scr_cpl_tag),
      .rd_data(cpl_qid)
  );

  always @(posedge clk) begin
    if (rst) begin
      cpl_err_d_reg <= 1'b0;
    end else begin
      cpl_err_d_reg <= s_scr_cpl_valid && s_scr_cpl_err;
    end
  end

  // Every failing completion is queued: the FIFO's space is the DMA engine's bound, so there
  // is no drop path (ce_s_ready is for the checker).
  wire ce_s_ready;
  wire ce_push = cpl_err_d_reg;

  /* verilator lint_off PINCONNECTEMPTY */
  // The count is not needed.
  omr_sync_fifo #(
      .WIDTH(QID_W),
      .DEPTH(4)
  ) u_cerrq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ce_push),
      .s_ready(ce_s_ready),
      .s_data (cpl_qid),
      .m_valid(m_cerr_valid),
      .m_ready(m_cerr_ready),
      .m_data (m_cerr_qid),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ev_piece   = piece_scr && m_scr_ready;
  assign ev_zls     = end_go && zls;
  assign ev_free    = end_go && mfree;
  assign ev_key_err = piece_take && rp_err;
  assign ev_cpl_err = cpl_err_d_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // The report FIFO's s_ready is checked, not used: a push always finds space.
  wire unused_ce;
  assign unused_ce = &{1'b0, ce_s_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
