// ktu_ref_model: the bench's reference model of the key unit's checks and translation,
// written from the key unit chapter (Checks and syndromes, the 4 KB split) and the DRAM
// structures chapter (Key table and page lists). It knows the key table as the test wrote it
// (regions by index; an index never written reads as zeros, so as not valid), the configured
// KEY_BASE and KEY_COUNT, and the DRAM error ranges.
//   * A zero-length request passes unchecked: one zero-length piece, no error.
//   * Key {index, tag}: a violation if index >= KEY_COUNT, the entry is not valid, its tag
//     differs, its PD differs, it lacks the right the access needs (gat: local read, rrd:
//     remote read, rpl/rtx: the request's acc), or [va, va + len) is not inside
//     [base, base + length).
//   * A key-entry read that returns an error gives OMR_ERR_KEY_WALK; so does a page-list
//     read of the request's (first) page, for an entry that passes the checks.
//   * A violation or walk error is one piece covering the whole request, err set, address
//     zero; the syndrome is OMR_ERR_LOC_PROT for a local access, OMR_ERR_REM_ACC for a remote
//     one. On the gather clients it is also reported on m_err with the request's qid.
//   * Otherwise: a contiguous region translates to pa + (va - base), split where the physical
//     address crosses 4 KB; a paged one to list[(va >> 12) - (base >> 12)] + va mod 4096,
//     split where the virtual address crosses 4 KB (the next piece at the next list entry).
// predict() returns 0 for a request whose outcome the specification leaves open (a crossing
// request whose second page-list read errors after the first piece was emitted); tests do not
// issue such requests.
class ktu_ref_model;
  ktu_region                         regions[int unsigned];
  bit              [`OMR_ADDR_W-1:0] key_base;
  int unsigned                       key_count;
  ktu_err_range                      err_ranges            [$];
  // Counts of predicted outcomes
  longint unsigned                   n_ok;
  longint unsigned                   n_split;
  longint unsigned                   n_viol;
  longint unsigned                   n_walk_err;
  longint unsigned                   n_zero;

  function bit [`OMR_ADDR_W-1:0] entry_addr(int unsigned index);
    return key_base + `OMR_ADDR_W'(index) * KEY_ENTRY_BYTES;
  endfunction

  function bit read_errs(bit [`OMR_ADDR_W-1:0] a, int unsigned n);
    foreach (err_ranges[i]) if (err_ranges[i].hits(a, n)) return 1'b1;
    return 1'b0;
  endfunction

  // The right bit an access needs, and whether it is a local access.
  static function int right_of(int client, bit [1:0] acc);
    if (client == CL_GAT) return RIGHT_LOCAL_READ;
    if (client == CL_RRD) return RIGHT_REMOTE_READ;
    case (acc)
      `OMR_ACC_LOCAL_READ:  return RIGHT_LOCAL_READ;
      `OMR_ACC_LOCAL_WRITE: return RIGHT_LOCAL_WRITE;
      `OMR_ACC_REMOTE_READ: return RIGHT_REMOTE_READ;
      default:              return RIGHT_REMOTE_WRITE;
    endcase
  endfunction

  static function bit is_local(int client, bit [1:0] acc);
    int r = right_of(client, acc);
    return r == RIGHT_LOCAL_READ || r == RIGHT_LOCAL_WRITE;
  endfunction

  // The reason the checks refuse r, or "" when they pass (walk errors are not considered).
  function string violation(ktu_req r);
    int unsigned        index = 32'(r.key[31:8]);
    ktu_region          e;
    bit          [64:0] end_va;
    bit          [64:0] end_rg;
    if (index >= key_count) return "key index not below KEY_COUNT";
    if (!regions.exists(index)) return "entry never written (not valid)";
    e = regions[index];
    if (!e.valid) return "entry not valid";
    if (e.tag != r.key[7:0]) return "key tag mismatch";
    if (e.pd != r.pd) return "PD mismatch";
    if (!e.rights[right_of(r.client, r.acc)]) return "right missing";
    end_va = 65'(r.va) + 65'(r.len);
    end_rg = 65'(e.va) + 65'(e.length);
    if (r.va < e.va || end_va > end_rg) return "range outside the region";
    return "";
  endfunction

  function ktu_piece new_piece(ktu_req r, bit [`OMR_ADDR_W-1:0] a, int unsigned n, bit first,
                               bit last);
    ktu_piece p = new();
    p.addr  = a;
    p.len   = n;
    p.first = first;
    p.last  = last;
    p.tag   = r.tag;
    return p;
  endfunction

  function void error_piece(ktu_req r, bit [`OMR_ERR_W-1:0] syn, string why);
    ktu_piece p = new_piece(r, '0, r.len, r.first, r.last);
    p.err = 1'b1;
    p.syn = syn;
    r.exp.push_back(p);
    r.why      = why;
    r.exp_code = syn;
    r.exp_rep  = (r.client == CL_GAT || r.client == CL_RRD);
  endfunction

  function bit predict(ktu_req r);
    string                         why;
    int unsigned                   index = 32'(r.key[31:8]);
    ktu_region                     e;
    int unsigned                   n1;
    int unsigned                   pg;
    bit          [`OMR_ADDR_W-1:0] a1;
    bit          [`OMR_ADDR_W-1:0] a2;
    bit          [ `OMR_ERR_W-1:0] syn;
    r.exp.delete();
    r.entry   = regions.exists(index) ? regions[index].str() : "no entry";
    r.exp_rep = 1'b0;
    r.why     = "";
    syn       = is_local(r.client, r.acc) ? `OMR_ERR_LOC_PROT : `OMR_ERR_REM_ACC;
    if (r.len == 0) begin
      ktu_piece p = new_piece(r, '0, 0, r.first, r.last);
      p.addr_dc = 1'b1;
      r.exp.push_back(p);
      n_zero++;
      return 1'b1;
    end
    if (index < key_count && read_errs(entry_addr(index), KEY_ENTRY_BYTES)) begin
      error_piece(r, `OMR_ERR_KEY_WALK, "key-entry read error");
      n_walk_err++;
      return 1'b1;
    end
    why = violation(r);
    if (why != "") begin
      error_piece(r, syn, why);
      n_viol++;
      return 1'b1;
    end
    e = regions[index];
    if (!e.paged) begin
      a1 = e.pa + `OMR_ADDR_W'(r.va - e.va);
      n1 = PAGE_BYTES - int'(a1 % `OMR_ADDR_W'(PAGE_BYTES));
      a2 = a1 + `OMR_ADDR_W'(n1);
    end else begin
      pg = int'((r.va >> 12) - (e.va >> 12));
      if (read_errs(e.pa + `OMR_ADDR_W'(pg) * PLE_BYTES, PLE_BYTES)) begin
        error_piece(r, `OMR_ERR_KEY_WALK, "page-list read error");
        n_walk_err++;
        return 1'b1;
      end
      a1 = e.pages[pg] + `OMR_ADDR_W'(r.va % 64'(PAGE_BYTES));
      n1 = PAGE_BYTES - int'(r.va % 64'(PAGE_BYTES));
      if (n1 < r.len) begin
        if (read_errs(e.pa + `OMR_ADDR_W'(pg + 1) * PLE_BYTES, PLE_BYTES)) return 1'b0;
        a2 = e.pages[pg+1];
      end
    end
    if (n1 >= r.len) begin
      r.exp.push_back(new_piece(r, a1, r.len, r.first, r.last));
    end else begin
      r.exp.push_back(new_piece(r, a1, n1, r.first, 1'b0));
      r.exp.push_back(new_piece(r, a2, r.len - n1, 1'b0, r.last));
      n_split++;
    end
    n_ok++;
    return 1'b1;
  endfunction
endclass
