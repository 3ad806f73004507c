// omr_wqe: a work request in the DRAM structures chapter's layout: a control block with up to
// two SGEs and continuation blocks of four. len is the sum of the SGE lengths unless set.
class omr_wqe extends omr_transaction;
  bit [ 7:0] opcode;
  bit [ 7:0] flags;
  bit [31:0] len;
  bit        len_set;
  bit [63:0] raddr;
  bit [31:0] rkey;
  bit [31:0] imm;
  bit [63:0] wrid;
  bit [63:0] sge_addr[$];
  bit [31:0] sge_len [$];
  bit [31:0] sge_key [$];

  function void add_sge(bit [63:0] addr, bit [31:0] n, bit [31:0] key);
    sge_addr.push_back(addr);
    sge_len.push_back(n);
    sge_key.push_back(key);
  endfunction

  function bit [31:0] total_len();
    bit [31:0] s = 0;
    if (len_set) return len;
    foreach (sge_len[i]) s += sge_len[i];
    return s;
  endfunction

  function int unsigned nblocks();
    int n = sge_addr.size();
    return 1 + ((n > 2) ? (n - 2 + 3) / 4 : 0);
  endfunction

  function bit signaled();
    return flags[`OMR_WQF_SIGNALED];
  endfunction

  protected static function void put(ref byte unsigned b[$], input int unsigned at,
                                     input bit [63:0] v, input int unsigned n);
    for (int unsigned i = 0; i < n; i++) b[at+i] = v[8*i+:8];
  endfunction

  // The WQE's blocks, nblocks() * 64 bytes, little-endian fields.
  function void to_bytes(ref byte unsigned b[$]);
    int unsigned at;
    b.delete();
    repeat (nblocks() * `OMR_BLK_BYTES) b.push_back(8'h00);
    put(b, `OMR_WQE_OPC, 64'(opcode), 1);
    put(b, `OMR_WQE_FLAGS, 64'(flags), 1);
    put(b, `OMR_WQE_NSGE, 64'(sge_addr.size()), 1);
    put(b, `OMR_WQE_LEN, 64'(total_len()), 4);
    put(b, `OMR_WQE_RADDR, raddr, 8);
    put(b, `OMR_WQE_RKEY, 64'(rkey), 4);
    put(b, `OMR_WQE_IMM, 64'(imm), 4);
    put(b, `OMR_WQE_WRID, wrid, 8);
    foreach (sge_addr[i]) begin
      at = (i < 2) ? `OMR_WQE_SGE0 + i * `OMR_SGE_BYTES :
          `OMR_BLK_BYTES * (1 + (i - 2) / 4) + ((i - 2) % 4) * `OMR_SGE_BYTES;
      put(b, at + `OMR_SGE_ADDR, sge_addr[i], 8);
      put(b, at + `OMR_SGE_LEN, 64'(sge_len[i]), 4);
      put(b, at + `OMR_SGE_KEY, 64'(sge_key[i]), 4);
    end
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "wqe opc %0d flags 0x%0h len %0d raddr 0x%0h rkey 0x%0h wrid 0x%0h %0d SGEs",
        opcode,
        flags,
        total_len(),
        raddr,
        rkey,
        wrid,
        sge_addr.size()
    );
  endfunction
endclass
