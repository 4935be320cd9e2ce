// Base sequence: body() creates transactions and sends them to a driver's mailbox. A sequence
// randomizes transaction scalars with randomize() and sizes payload arrays in post_randomize(),
// once per transaction, never per cycle.
class idscp_dv_sequence #(
    type T = idscp_dv_transaction
);

  string       name;
  mailbox #(T) out_mbx;
  int unsigned num_items = 1;

  function new(string name, mailbox#(T) out_mbx);
    this.name    = name;
    this.out_mbx = out_mbx;
  endfunction

  // Sends one item to the driver.
  virtual task send(T item);
    out_mbx.put(item);
  endtask

  virtual task body();
  endtask

endclass
