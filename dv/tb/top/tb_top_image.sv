// Program images of the top-level testbench: path lookup from the run folder, the split of an
// image into its TCM part (boot-loaded over the AXI4 subordinate) and its memory-window part
// (preloaded into the AXI4 memory), and the padding of the TCM part to whole, aligned 8-byte
// words so that every boot-load beat has full strobes and the subordinate can combine beat
// pairs into whole 64-bit ITCM words.
class tb_top_image;

  // A path given relative to the repository root, found from the run folder (the runner runs
  // in build/test/<tb>-<config>/<test>/) by trying the parent folders in turn.
  static function string resolve(string path);
    string p = path;
    for (int i = 0; i < 8; i++) begin
      int fd = $fopen(p, "r");
      if (fd != 0) begin
        $fclose(fd);
        return p;
      end
      p = {"../", p};
    end
    return path;
  endfunction

  // Loads an image; returns null (and reports) when the file cannot be read.
  static function idscp_hex_image load(string path);
    idscp_hex_image img = new();
    string          p = resolve(path);
    if (!img.load(p)) begin
      idscp_dv_report::error("image", {"cannot read ", path});
      return null;
    end
    idscp_dv_report::info("image", $sformatf("%s: %0d bytes", p, img.size()));
    return img;
  endfunction

  // Bytes of src below (mem_part = 0) or at and above (mem_part = 1) 0x8000_0000 into dst;
  // the TCM part is padded with zero bytes to whole 8-byte words.
  static function void split(idscp_hex_image src, idscp_hex_image dst, bit mem_part);
    longint unsigned a;
    if (src == null || src.bytes.first(a) == 0) return;
    do begin
      bit is_mem = (a >= 64'h8000_0000);
      if (is_mem == mem_part) begin
        if (!mem_part) begin
          longint unsigned base = a & ~64'h7;
          for (int unsigned k = 0; k < 8; k++) begin
            if (dst.bytes.exists(base + 64'(k)) == 0) dst.bytes[base+64'(k)] = 8'h00;
          end
        end
        dst.bytes[a] = src.bytes[a];
      end
    end while (src.bytes.next(
        a
    ) != 0);
  endfunction

endclass
