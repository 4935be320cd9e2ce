// Test tcm_ecc: directed ECC cases on the ITCM and on both DTCM banks, each error injected by
// flipping bits of the stored code word in the RAM model. A single error is corrected on read
// with a correctable event carrying the model's syndrome and written back, so the next read
// sees a clean word and raises nothing; a partial write or AMO over a single error writes the
// merged word back clean. A double error gives poison and an uncorrectable event on reads. A
// partial write by ctrl_d or sub over it repairs the word: answered without poison or err, one
// uncorrectable event, and the word then reads back with the written bytes and zero elsewhere
// and no further event. A compute partial write and every AMO over it (any port) give poison
// and an uncorrectable event, write nothing, and the error stays until a full-word write.
task automatic test_tcm_ecc();
  bit          [31:0] words [3];
  int unsigned        seen0;
  int unsigned        seen1;
  words[0] = itcm_lo + 32'h40;
  words[1] = priv_end + 32'h40;  // bank 0
  words[2] = priv_end + 32'h44;  // bank 1
  init_windows();
  foreach (words[w]) begin
    bit [31:0] a = words[w];
    bit        itcm = (w == 0);
    bit [ 7:0] full = itcm ? 8'hFF : (a[2] ? 8'hF0 : 8'h0F);
    for (int rep = 0; rep < 8; rep++) begin
      // Writer of the read-modify-write: in the ITCM ctrl_d or sub partial writes; in the DTCM
      // partial writes by cmp_d, ctrl_d and sub and AMOs by cmp_d, ctrl_d and sub.
      int                    wp;
      bit                    amo;
      bit                    repair;
      bit             [63:0] wd = {$urandom, $urandom};
      bit             [ 7:0] part = itcm ? 8'($urandom_range(254, 1)) : half_be(a, 1'b1);
      bit             [63:0] fixed_word;
      idscp_tcm_req_t        wr;
      if (itcm) begin
        wp  = rep[0] ? 2 : 0;
        amo = 1'b0;
      end else begin
        case (rep)
          0, 6: begin
            wp  = 3;
            amo = 1'b0;
          end
          1: begin
            wp  = 3;
            amo = 1'b1;
          end
          2, 7: begin
            wp  = 0;
            amo = 1'b0;
          end
          3: begin
            wp  = 2;
            amo = 1'b0;
          end
          4: begin
            wp  = 0;
            amo = 1'b1;
          end
          default: begin
            wp  = 2;
            amo = 1'b1;
          end
        endcase
      end
      repair = !amo && wp != 3;
      for (int b = 0; b < 8; b++) fixed_word[8*b+:8] = part[b] ? wd[8*b+:8] : 8'h00;
      // Single error: a read corrects and writes it back, the second read is clean; then a
      // second single error is cleaned by a partial write (or AMO).
      seen0 = err_sb.seen;
      inject(a, 1);
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      void'(tb_check(!model.flips.exists(model.key_of(a)), "model still holds the error"));
      dir_q[2].push_back(mk_req(2, a, 1'b0, full, '0, AmoNone));
      drain();
      inject(a, 1);
      if (amo) dir_q[wp].push_back(mk_req(wp, a, 1'b1, full, {$urandom, $urandom}, AmoAdd));
      else dir_q[wp].push_back(mk_req(wp, a, 1'b1, part, {$urandom, $urandom}, AmoNone));
      drain();
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      void'(tb_check(
          err_sb.seen == seen0 + 2,
          $sformatf(
              "word %08h single errors: %0d events, expected 2", a, err_sb.seen - seen0)
      ));
      void'(tb_check(!model.flips.exists(model.key_of(a)), "model still holds the error"));
      // Double error: read, partial write (or AMO), read, full write, read.
      seen0 = err_sb.seen;
      inject(a, 2);
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      if (amo) wr = mk_req(wp, a, 1'b1, full, wd, AmoSwap);
      else wr = mk_req(wp, a, 1'b1, part, wd, AmoNone);
      last_poison[wp] = repair;  // the opposite of the expected value
      last_err[wp] = 1'b1;
      dir_q[wp].push_back(wr);
      drain();
      void'(tb_check(
          !last_err[wp] && last_poison[wp] == !repair,
          $sformatf(
              "word %08h double error, port %0d %s: err %0b poison %0b, expected err 0 poison %0b",
              a,
              wp,
              amo ? "AMO" : "partial write",
              last_err[wp],
              last_poison[wp],
              !repair)
      ));
      seen1 = err_sb.seen;
      last_rdata[2] = ~fixed_word;
      last_poison[2] = repair;
      dir_q[2].push_back(mk_req(2, a, 1'b0, full, '0, AmoNone));
      drain();
      if (repair) begin
        // The repaired word: the written bytes, zero elsewhere, clean check bits.
        void'(tb_check(
            !last_poison[2] && last_rdata[2] == fixed_word,
            $sformatf(
                "word %08h after repair by port %0d: rdata %016h poison %0b, expected %016h",
                a,
                wp,
                last_rdata[2],
                last_poison[2],
                fixed_word)
        ));
        void'(tb_check(
            err_sb.seen == seen1,
            $sformatf(
                "word %08h after repair: %0d ECC events on the read, expected none",
                a,
                err_sb.seen - seen1)
        ));
        void'(tb_check(!model.flips.exists(model.key_of(a)), "model still holds the error"));
      end else begin
        void'(tb_check(
            last_poison[2],
            $sformatf(
                "word %08h: the dropped write left no poison on the next read", a)
        ));
      end
      dir_q[0].push_back(mk_req(0, a, 1'b1, full, {$urandom, $urandom}, AmoNone));
      drain();
      dir_q[0].push_back(mk_req(0, a, 1'b0, full, '0, AmoNone));
      drain();
      void'(tb_check(
          err_sb.seen == seen0 + (repair ? 2 : 3),
          $sformatf(
              "word %08h double error: %0d events, expected %0d",
              a,
              err_sb.seen - seen0,
              repair ? 2 : 3)
      ));
    end
  end
endtask
