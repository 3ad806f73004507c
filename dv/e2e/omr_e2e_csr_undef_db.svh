// omr_e2e_csr_undef_db: doorbell and push-window addresses of queues and CQs that do not exist
// (Register map, access rules: "an undefined address answers SLVERR and reads as zero";
// Regions: the SQ and RQ doorbells hold 4 bytes per queue, the CQ doorbells 8 bytes per CQ,
// the push windows 128 bytes per queue, for the configuration's NUM_QP + NUM_RAW queues and
// NUM_CQ CQs). On both instances, with NQ = NUM_QP + NUM_RAW:
//   reads of 0x100000 + 4 NQ, 0x11FFFC, 0x120000 + 4 NQ, 0x13FFFC, 0x140000 + 8 NUM_CQ and
//   + 4, 0x400000 + 128 NQ and + 64, 0x700000 and 0x7FFFFC answer SLVERR with data 0;
//   writes of the same addresses answer SLVERR;
//   controls: reads of the SQ and RQ doorbells of queues 0 and NQ - 1, the CQ doorbell words of
//   CQs 0 and NUM_CQ - 1 and the push-window words 0 and 64 of queue NQ - 1 answer OKAY with
//   data 0 (write-only locations read as zero).
// Then one Write on one connection (the scoreboard's checks; the block still works).
class omr_e2e_csr_undef_db extends omr_e2e_base;
  localparam int unsigned NQ = omr_tb_cfg_pkg::NUM_QP + omr_tb_cfg_pkg::NUM_RAW;
  localparam int unsigned NCQ = omr_tb_cfg_pkg::NUM_CQ;

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  protected task rd_exp(int node, bit [23:0] a, bit [1:0] exp_resp, string what);
    bit [ 1:0] resp;
    bit [31:0] v;
    env.node[node].axil.read(a, v, resp);
    void'(check(
        resp == exp_resp && v == 0,
        $sformatf(
            "%s read of %s (0x%06h): response %0d data 0x%08h, expected %0d and 0",
            env.node[node].label,
            what,
            a,
            resp,
            v,
            exp_resp)
    ));
  endtask

  protected task wr_exp(int node, bit [23:0] a, bit [1:0] exp_resp, string what);
    bit [1:0] resp;
    env.node[node].axil.write(a, 32'h0000_0001, 4'hF, resp);
    void'(check(
        resp == exp_resp,
        $sformatf(
            "%s write of %s (0x%06h): response %0d, expected %0d",
            env.node[node].label,
            what,
            a,
            resp,
            exp_resp)
    ));
  endtask

  protected task addr_checks(int node);
    bit    [23:0] bad     [$];
    string        bad_name[$];
    bad.push_back(`OMR_RB_SQDB + 24'(4 * NQ));
    bad_name.push_back("the SQ doorbell of queue NUM_QP + NUM_RAW");
    bad.push_back(24'h11FFFC);
    bad_name.push_back("the last word of the SQ doorbell region");
    bad.push_back(`OMR_RB_RQDB + 24'(4 * NQ));
    bad_name.push_back("the RQ doorbell of queue NUM_QP + NUM_RAW");
    bad.push_back(24'h13FFFC);
    bad_name.push_back("the last word of the RQ doorbell region");
    bad.push_back(`OMR_RB_CQDB + 24'(8 * NCQ));
    bad_name.push_back("the CQ doorbell (+0) of CQ NUM_CQ");
    bad.push_back(`OMR_RB_CQDB + 24'(8 * NCQ) + 24'd4);
    bad_name.push_back("the CQ arm doorbell (+4) of CQ NUM_CQ");
    bad.push_back(`OMR_RB_PUSH + 24'(`OMR_PUSH_STRIDE * NQ));
    bad_name.push_back("push-window word 0 of queue NUM_QP + NUM_RAW");
    bad.push_back(`OMR_RB_PUSH + 24'(`OMR_PUSH_STRIDE * NQ) + 24'(`OMR_PUSH_IDX_OFF));
    bad_name.push_back("the push-window index word of queue NUM_QP + NUM_RAW");
    bad.push_back(24'h700000);
    bad_name.push_back("0x700000 (push region, no queue)");
    bad.push_back(24'h7FFFFC);
    bad_name.push_back("0x7FFFFC (push region, no queue)");
    foreach (bad[i]) rd_exp(node, bad[i], `OMR_AXI_RESP_SLVERR, bad_name[i]);
    foreach (bad[i]) wr_exp(node, bad[i], `OMR_AXI_RESP_SLVERR, bad_name[i]);
    // Controls: locations that exist read as zero with OKAY.
    rd_exp(node, `OMR_RB_SQDB, 2'b00, "the SQ doorbell of queue 0");
    rd_exp(node, `OMR_RB_SQDB + 24'(4 * (NQ - 1)), 2'b00, "the SQ doorbell of the last queue");
    rd_exp(node, `OMR_RB_RQDB, 2'b00, "the RQ doorbell of queue 0");
    rd_exp(node, `OMR_RB_RQDB + 24'(4 * (NQ - 1)), 2'b00, "the RQ doorbell of the last queue");
    rd_exp(node, `OMR_RB_CQDB, 2'b00, "the CQ doorbell of CQ 0");
    rd_exp(node, `OMR_RB_CQDB + 24'(8 * (NCQ - 1)), 2'b00, "the CQ doorbell of the last CQ");
    rd_exp(node, `OMR_RB_CQDB + 24'(8 * (NCQ - 1)) + 24'd4, 2'b00,
           "the CQ arm doorbell of the last CQ");
    rd_exp(node, `OMR_RB_PUSH + 24'(`OMR_PUSH_STRIDE * (NQ - 1)), 2'b00,
           "push-window word 0 of the last queue");
    rd_exp(node, `OMR_RB_PUSH + 24'(`OMR_PUSH_STRIDE * (NQ - 1)) + 24'(`OMR_PUSH_IDX_OFF), 2'b00,
           "the push-window index word of the last queue");
  endtask

  virtual task body();
    omr_cq      cq;
    omr_wqe     w;
    omr_ref_msg m;
    env.wd.set_note("reads and writes of undefined doorbell and push-window addresses");
    for (int i = 0; i < 2; i++) addr_checks(i);
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 8, 1'b1, cq);
      make_cq(i, 1, 8, 1'b1, cq);
      make_regions(i, 1, 16384, 1, 65536);
    end
    connect(1, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    env.enable();
    w       = write_wqe(conns[0], 0, 1'b0, 3000, 2, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(conns[0], 0, w, 1'b0, m);
    ring(conns[0], 0);
    drain_traffic("a Write after the address checks");
    finish_e2e();
  endtask
endclass
