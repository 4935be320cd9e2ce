// Test parity: the parity cell against a model of its specification (the parity of each group
// counted bit by bit, inverted for odd parity): random words, parity_o of every group, err_o
// low for the matching stored parity and high exactly in the groups whose stored bit is
// flipped.
task automatic test_parity(input int unsigned words);
  for (int unsigned n = 0; n < words; n++) begin
    logic [3:0] exp0;
    logic [2:0] exp1;
    logic [3:0] flip0;
    logic [2:0] flip1;
    pa_data0 = $urandom;
    pa_data1 = {7'($urandom), 32'($urandom)};
    for (int g = 0; g < 4; g++) begin
      int ones = 0;
      for (int b = 0; b < 8; b++) ones += int'(pa_data0[g*8+b]);
      exp0[g] = ones[0];
    end
    for (int g = 0; g < 3; g++) begin
      int ones = 0;
      for (int b = 0; b < 13; b++) ones += int'(pa_data1[g*13+b]);
      exp1[g] = ~ones[0];
    end
    flip0 = (n % 2 == 0) ? 4'($urandom) : 4'h0;
    flip1 = (n % 2 == 0) ? 3'($urandom) : 3'h0;
    pa_parity_in0 = exp0 ^ flip0;
    pa_parity_in1 = exp1 ^ flip1;
    #1;
    void'(tb_check(
        pa_parity0 == exp0,
        $sformatf(
            "parity0 data %08h: parity %04b, model %04b", pa_data0, pa_parity0, exp0)
    ));
    void'(tb_check(
        pa_err0 == flip0,
        $sformatf(
            "parity0 data %08h: err %04b, flipped %04b", pa_data0, pa_err0, flip0)
    ));
    void'(tb_check(
        pa_parity1 == exp1,
        $sformatf(
            "parity1 data %010h: parity %03b, model %03b", pa_data1, pa_parity1, exp1)
    ));
    void'(tb_check(
        pa_err1 == flip1,
        $sformatf(
            "parity1 data %010h: err %03b, flipped %03b", pa_data1, pa_err1, flip1)
    ));
    @(negedge clk);
  end
endtask
