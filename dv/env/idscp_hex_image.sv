// A program image in the format of objcopy -O verilog: "@<hex byte address>" lines and hex
// byte tokens, byte addressed.
class idscp_hex_image;

  bit [7:0] bytes[longint unsigned];

  // Returns 0 when the file cannot be read.
  function bit load(string path);
    int              fd;
    string           tok;
    longint unsigned addr = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if (tok.len() > 1 && tok[0] == "@") begin
        addr = 64'(tok.substr(1, tok.len() - 1).atohex());
      end else begin
        bytes[addr] = 8'(tok.atohex());
        addr++;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function int unsigned size();
    return bytes.num();
  endfunction

endclass
