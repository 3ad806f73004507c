// omr_cov_nak: ACK and NAK kinds seen on the link (Transport format, ACK/NAK syndrome), from
// every ACK frame the link model handled, by syndrome and by what the link did with it.
class omr_cov_nak;
  int unsigned kind;  // 0 ACK, 1 RNR NAK, 2 NAK sequence, 3 NAK invalid, 4 NAK access, 5 NAK op
  int unsigned action;  // 0 passed, 1 dropped, 2 duplicated, 3 reordered, 4 corrupted

  covergroup cg_nak;
    cp_kind: coverpoint kind {
      bins ack = {0};
      bins rnr_nak = {1};
      bins nak_seq = {2};
      bins nak_invalid = {3};
      bins nak_access = {4};
      bins nak_op = {5};
    }
    cp_action: coverpoint action {
      bins passed = {0};
      bins dropped = {1};
      bins duplicated = {2};
      bins reordered = {3};
      bins corrupted = {4};
    }
  endgroup

  function new();
    cg_nak = new();
  endfunction

  // Returns 0 for a syndrome outside the defined set (not sampled).
  function bit sample_syn(bit [7:0] syn, string link_action);
    case (syn[7:5])
      3'd0: kind = 0;
      3'd1: kind = 1;
      default: begin
        if (syn == `OMR_SYN_NAK_SEQ) kind = 2;
        else if (syn == `OMR_SYN_NAK_INV) kind = 3;
        else if (syn == `OMR_SYN_NAK_ACC) kind = 4;
        else if (syn == `OMR_SYN_NAK_OP) kind = 5;
        else return 1'b0;
      end
    endcase
    case (link_action)
      "drop": action = 1;
      "dup": action = 2;
      "reorder": action = 3;
      "corrupt": action = 4;
      default: action = 0;
    endcase
    cg_nak.sample();
    return 1'b1;
  endfunction
endclass
