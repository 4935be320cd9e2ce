// Test secded_39_32 / secded_72_64: for each of num_words data words (corner words first,
// then random): the encoder against the model; the clean word; every single-bit error of the
// code word (corrected, err_single, not err_double, syndrome as the model); every double-bit
// error for the first num_exhaustive words and random double errors for the rest (err_double,
// never err_single, syndrome as the model). Also checks the generated table against the
// specified column properties.
task automatic test_secded(input int unsigned which, input int unsigned num_words,
                           input int unsigned num_exhaustive, input int unsigned num_random_dbl);
  idscp_secded_model        m;
  int unsigned              k = (which == 0) ? 32 : 64;
  int unsigned              r = (which == 0) ? 7 : 8;
  int unsigned              n = k + r;
  bit                [63:0] data;
  bit                [71:0] code;
  bit                [71:0] bad;
  bit                [63:0] m_data;
  bit                [ 7:0] m_syn;
  bit                       m_single;
  bit                       m_double;
  string                    problem;
  m = new(k, r);
  for (int unsigned i = 0; i < r; i++) begin
    m.mask[i] = (which == 0) ? 64'(idscp_secded_pkg::Secded3932DataMask[i]) :
                               idscp_secded_pkg::Secded7264DataMask[i];
  end
  m.derive_columns();
  problem = m.table_problem();
  void'(tb_check(problem == "", {"SECDED table: ", problem}));
  for (int unsigned j = 0; j < k; j++) begin
    bit [7:0] col = (which == 0) ? 8'(idscp_secded_pkg::Secded3932Column[j]) :
                                   idscp_secded_pkg::Secded7264Column[j];
    void'(tb_check(
        col == m.column[j],
        $sformatf(
            "Column[%0d] %02h disagrees with the masks (%02h)", j, col, m.column[j])
    ));
  end
  for (int unsigned w = 0; w < num_words; w++) begin
    case (w)
      0: data = '0;
      1: data = '1;
      2: data = {32{2'b01}};
      3: data = {32{2'b10}};
      default: data = {$urandom, $urandom};
    endcase
    if (k == 32) data[63:32] = '0;
    code = m.encode(data);
    enc_apply(which, data);
    void'(tb_check(
        enc_code(
            which
        ) == code,
        $sformatf(
            "encode %016h: %018h, model %018h", data, enc_code(which), code)
    ));
    dec_expect(which, code, data, 8'h0, 1'b0, 1'b0, "clean");
    for (int unsigned b = 0; b < n; b++) begin
      bad = code;
      bad[b] = ~bad[b];
      m.decode(bad, m_data, m_syn, m_single, m_double);
      void'(tb_check(m_single && m_data == data, "model does not correct a single error"));
      dec_expect(which, bad, data, m_syn, 1'b1, 1'b0, $sformatf("single bit %0d", b));
    end
    if (w < num_exhaustive) begin
      for (int unsigned b0 = 0; b0 < n; b0++) begin
        for (int unsigned b1 = b0 + 1; b1 < n; b1++) begin
          bad = code;
          bad[b0] = ~bad[b0];
          bad[b1] = ~bad[b1];
          m.decode(bad, m_data, m_syn, m_single, m_double);
          dec_expect_double(which, bad, m_syn, $sformatf("double bits %0d,%0d", b0, b1));
        end
      end
    end else begin
      for (int unsigned t = 0; t < num_random_dbl; t++) begin
        int unsigned b0 = $urandom_range(n - 1);
        int unsigned b1 = $urandom_range(n - 1);
        if (b0 == b1) b1 = (b0 + 1) % n;
        bad = code;
        bad[b0] = ~bad[b0];
        bad[b1] = ~bad[b1];
        m.decode(bad, m_data, m_syn, m_single, m_double);
        dec_expect_double(which, bad, m_syn, $sformatf("double bits %0d,%0d", b0, b1));
      end
    end
  end
endtask
