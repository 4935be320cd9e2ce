// Testbench console of the top-level testbench: the control core stores one character at a
// time to the console address (dv/tests/cases/top_common.h, TOP_CONSOLE); a newline prints the
// line as "CONSOLE: <line>".
class tb_top_console;

  string       text  = "";
  int unsigned lines = 0;

  function void putc(logic [7:0] c);
    if (c == 8'h0A) begin
      $display("CONSOLE: %s", text);
      text = "";
      lines++;
    end else if (c >= 8'h20 && c < 8'h7F) begin
      text = $sformatf("%s%c", text, c);
    end else begin
      text = $sformatf("%s\\x%02h", text, c);
    end
  endfunction

  function void flush();
    if (text.len() > 0) $display("CONSOLE: %s", text);
    text = "";
  endfunction

endclass
