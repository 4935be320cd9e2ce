// One interrupt from one source: which source, after how many cycles, and for an edge source
// the pulse width. Whether a source is level or edge is a property of the source
// (idscp_irq_driver::edge_mask), as the interrupt controller is configured per source.
class idscp_irq_txn extends idscp_dv_transaction;

  rand int unsigned src;
  rand int unsigned delay;
  rand int unsigned width;
  int unsigned      num_src      = 64;
  bit               is_edge;
  longint unsigned  raise_cycle;
  longint unsigned  ack_cycle;

  constraint c_src {src < num_src;}
  constraint c_delay {
    delay dist {
      0 := 1,
      [1 : 10] := 4,
      [11 : 60] := 2
    };
  }
  constraint c_width {width inside {[1 : 3]};}

  function new();
    super.new();
  endfunction

  virtual function string convert2string();
    return $sformatf("#%0d src=%0d %s delay=%0d", seq_num, src, is_edge ? "edge" : "level", delay);
  endfunction

endclass
