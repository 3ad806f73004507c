// omr_ref_exp_event: one async event ring entry the reference model predicts (DRAM
// structures, Async event ring): node, type, syndrome and the QPN or CQN it names.
class omr_ref_exp_event extends omr_transaction;
  int           node;
  bit    [ 7:0] typ;
  bit    [ 7:0] syn;
  bit    [31:0] ident;
  string        what;

  function new(int node, bit [7:0] typ, bit [7:0] syn, bit [31:0] ident, string what);
    super.new();
    this.node  = node;
    this.typ   = typ;
    this.syn   = syn;
    this.ident = ident;
    this.what  = what;
  endfunction

  function bit same(bit [7:0] t, bit [7:0] s, bit [31:0] i);
    return t == typ && s == syn && i == ident;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: event type %0d syndrome 0x%02h id %0d (%s)",
        (node == 0) ? "A" : "B",
        typ,
        syn,
        ident,
        what
    );
  endfunction
endclass
