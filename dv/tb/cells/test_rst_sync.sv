// Test rst_sync: the reset input is asserted and released at random times, unaligned to the
// clock. rst_no falls at once with the input (asynchronous assertion), stays low through the
// first rising edge after the release and is high after the second (synchronous release after
// two edges). In test mode rst_no follows the input at all times.
task automatic test_rst_sync(input int unsigned count);
  for (int unsigned n = 0; n < count; n++) begin
    rs_test_mode = (n % 4 == 3);
    #($urandom_range(4000, 100) * 1ps);
    rs_rst_n = 1'b0;
    #1ps;
    void'(tb_check(rs_rst_no == 1'b0, "reset output not low at once after assertion"));
    #($urandom_range(9000, 10) * 1ps);
    rs_rst_n = 1'b1;
    #1ps;
    if (rs_test_mode) begin
      void'(tb_check(rs_rst_no == 1'b1, "test mode: reset output does not follow the input"));
      continue;
    end
    void'(tb_check(rs_rst_no == 1'b0, "reset output released asynchronously"));
    @(posedge clk);
    #1ps;
    void'(tb_check(rs_rst_no == 1'b0, "reset output released after one edge"));
    @(posedge clk);
    #1ps;
    void'(tb_check(rs_rst_no == 1'b1, "reset output still low after two edges"));
  end
endtask
