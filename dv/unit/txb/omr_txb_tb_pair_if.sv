// omr_txb_tb_pair_if: the ports of the request class's descriptor table (omr_txb_pair: pairing
// by frame handle, TX frame builder chapter, Structure), observed by the unit testbench through
// hierarchical references (omr_txb_tb) for txb_pair_mon: the descriptor writes with their
// sums, the payload stream's head and the beat announced for the next cycle, and the offer of
// the next frame to start with its handshake. Handles are zero-extended to OMR_TXH_W bits.
// Nothing is driven into the design from here.
interface omr_txb_tb_pair_if (
    input logic clk
);
  logic                  rst;
  // descriptor writes
  logic                  s_valid;
  logic [ `OMR_HD_W-1:0] s_desc;
  logic [          15:0] s_ip_csum;
  logic [          15:0] s_udp_sum;
  logic [`OMR_TXH_W-1:0] s_hdl;
  // payload head and the announced beat
  logic                  s_data_valid;
  logic [`OMR_TXH_W-1:0] s_data_hdl;
  logic                  s_next_valid;
  logic [`OMR_TXH_W-1:0] s_next_hdl;
  // the frame offered to start
  logic                  m_valid;
  logic                  m_ready;
  logic [ `OMR_HD_W-1:0] m_desc;
  logic [          15:0] m_ip_csum;
  logic [          15:0] m_udp_sum;
  logic [`OMR_TXH_W-1:0] m_hdl;
endinterface
