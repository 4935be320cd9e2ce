// Independent model of the Hsiao SECDED codes, written from the code layout in the common
// cells' specification: check bit i is the XOR of the data bits in DataMask[i]; the syndrome
// is recomputed check XOR received check; zero means clean, a data column j means data bit j
// is wrong, a unit vector means a check bit is wrong, anything else is uncorrectable.
// Widths up to (72,64); 'k' is the number of data bits and 'r' of check bits.
class idscp_secded_model;

  int unsigned k;
  int unsigned r;
  bit [63:0]   mask[8];    // data mask of each check bit
  bit [7:0]    column[64]; // syndrome of each data bit, from the masks

  function new(int unsigned k, int unsigned r);
    this.k = k;
    this.r = r;
    for (int unsigned i = 0; i < 8; i++) mask[i] = '0;
    for (int unsigned j = 0; j < 64; j++) column[j] = '0;
  endfunction

  // The (39,32) or (72,64) code of the specification, from its generated parity-check table.
  static function idscp_secded_model create(int unsigned data_bits);
    idscp_secded_model m;
    if (data_bits == 32) begin
      m = new(32, 7);
      for (int unsigned i = 0; i < 7; i++) m.mask[i] = 64'(idscp_secded_pkg::Secded3932DataMask[i]);
    end else begin
      m = new(64, 8);
      for (int unsigned i = 0; i < 8; i++) m.mask[i] = idscp_secded_pkg::Secded7264DataMask[i];
    end
    m.derive_columns();
    return m;
  endfunction

  // Derives the data columns from the masks (column j bit i = mask i bit j).
  function void derive_columns();
    for (int unsigned j = 0; j < k; j++) begin
      for (int unsigned i = 0; i < r; i++) column[j][i] = mask[i][j];
    end
  endfunction

  function bit [7:0] check_bits(bit [63:0] data);
    bit [7:0] c = '0;
    for (int unsigned i = 0; i < r; i++) c[i] = ^(data & mask[i]);
    return c;
  endfunction

  function bit [71:0] encode(bit [63:0] data);
    bit [71:0] code = '0;
    for (int unsigned j = 0; j < k; j++) code[j] = data[j];
    for (int unsigned i = 0; i < r; i++) code[k+i] = check_bits(data) [i];
    return code;
  endfunction

  // Decodes a code word: corrected data, syndrome, single and double flags.
  function void decode(bit [71:0] code, output bit [63:0] data, output bit [7:0] syndrome,
                       output bit single, output bit double_err);
    bit [63:0] d = '0;
    bit [ 7:0] rc = '0;
    for (int unsigned j = 0; j < k; j++) d[j] = code[j];
    for (int unsigned i = 0; i < r; i++) rc[i] = code[k+i];
    syndrome   = check_bits(d) ^ rc;
    single     = 1'b0;
    double_err = 1'b0;
    if (syndrome != 0) begin
      if ($countones(syndrome) == 1) single = 1'b1;
      for (int unsigned j = 0; j < k; j++) begin
        if (column[j] == syndrome) begin
          single = 1'b1;
          d[j]   = ~d[j];
        end
      end
      double_err = !single;
    end
    data = d;
  endfunction

  // Properties the specification states for the tables: distinct, odd-weight, non-unit
  // columns. Returns an empty string when they hold.
  function string table_problem();
    for (int unsigned j = 0; j < k; j++) begin
      if ($countones(column[j]) % 2 == 0) return $sformatf("column %0d has even weight", j);
      if ($countones(column[j]) == 1) return $sformatf("column %0d is a unit vector", j);
      for (int unsigned m = 0; m < j; m++) begin
        if (column[m] == column[j]) return $sformatf("columns %0d and %0d equal", m, j);
      end
    end
    return "";
  endfunction

endclass
