// ctx_err_exp: an error report the DUT owes on m_err_* after the DRAM model returned an error.
class ctx_err_exp;
  bit     [3:0] code;
  int           qid;
  longint       earliest;  // the DUT received the error in this cycle
  longint       deadline;  // no report by this cycle is a failure
endclass
