// Base monitor: observes an interface passively and publishes every complete transaction to
// the mailboxes connected to it (scoreboards, coverage).
class idscp_dv_monitor #(
    type T = idscp_dv_transaction
);

  string       name;
  mailbox #(T) subscribers[$];
  int unsigned published       = 0;

  function new(string name);
    this.name = name;
  endfunction

  function void connect(mailbox#(T) mbx);
    subscribers.push_back(mbx);
  endfunction

  function void publish(T item);
    foreach (subscribers[i]) begin
      void'(subscribers[i].try_put(item));
    end
    published++;
  endfunction

  virtual task run();
  endtask

endclass
