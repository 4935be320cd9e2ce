// One APB4 transfer: address, direction, write data and strobes (randomized), and the read
// data, error flag and wait states of the completer.
class idscp_apb_txn extends idscp_dv_transaction;

  rand bit                 write;
  rand bit          [31:0] addr;
  rand bit          [31:0] wdata;
  rand bit          [ 3:0] strb;
  bit               [ 2:0] prot;
  bit               [31:0] rdata;
  bit                      slverr;
  int unsigned             wait_states;
  rand int unsigned        idle_cycles;  // idle cycles before the transfer

  bit               [31:0] addr_lo                                          = 32'h0;
  bit               [31:0] addr_hi                                          = 32'hFF;  // inclusive

  constraint c_addr {
    addr >= addr_lo;
    addr <= addr_hi;
    addr[1:0] == 2'b00;
  }
  constraint c_strb {!write -> strb == 4'h0;}
  constraint c_idle {
    idle_cycles dist {
      0 := 3,
      [1 : 4] := 1
    };
  }

  function new();
    super.new();
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "#%0d %s addr=%08h wdata=%08h strb=%0h rdata=%08h err=%0d",
        seq_num,
        write ? "WR" : "RD",
        addr,
        wdata,
        strb,
        rdata,
        slverr
    );
  endfunction

endclass
