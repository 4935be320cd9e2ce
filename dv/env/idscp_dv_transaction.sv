// Base of every transaction: a sequence number and a printable form.
class idscp_dv_transaction;

  static int unsigned next_seq_num = 0;
  int unsigned        seq_num;

  function new();
    seq_num = next_seq_num;
    next_seq_num++;
  endfunction

  virtual function string convert2string();
    return $sformatf("#%0d", seq_num);
  endfunction

endclass
