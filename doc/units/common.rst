Common cells
============

The small cells every unit builds from, in ``rtl/common``. Technology-dependent cells (RAMs,
clock gate, synchronizers, triplicated register) have a behavioural model here; the asap7 flow
maps the RAM wrappers to macros from ``syn/``. Every cell checks its parameters at elaboration
and carries assertions through ``idscp_assert.svh``.

Port lists
----------

The port lists below are binding for the units that instantiate the cells.

``idscp_tmr_reg #(Width, ResetVal)``
  ``clk_i, rst_ni, en_i, d_i[Width], q_o[Width], mismatch_o``. Three copies of a ``Width``-bit
  register, each marked ``(* keep *)`` so that synthesis cannot merge them; ``q_o`` is the
  bitwise majority of the three. Every copy loads ``en_i ? d_i : q_o`` on each edge, so a
  single upset in one copy is scrubbed on the next edge whether or not the register is
  enabled. ``mismatch_o`` is high in a cycle when any bit of the three copies disagrees.
  Latency: one cycle, as a plain register.

``idscp_secded_39_32_enc``, ``idscp_secded_39_32_dec``, ``idscp_secded_72_64_enc``, ``idscp_secded_72_64_dec``
  Hsiao SECDED codes. Encoder: ``data_i`` to ``code_o`` (``{check, data}``, check bits on
  top). Decoder: ``code_i`` to ``data_o`` (corrected), ``syndrome_o``, ``err_single_o``
  (corrected), ``err_double_o`` (uncorrectable). Combinational. The parity-check matrices are
  generated tables (``rtl/common/idscp_secded_pkg.sv``), written by ``util/gen_secded.py``.

``idscp_fifo_sync #(Width, Depth, FallThrough)``
  ``clk_i, rst_ni, flush_i, push_valid_i, push_ready_o, push_data_i, pop_valid_o, pop_ready_i,
  pop_data_o, count_o``. Valid/ready on both sides. ``FallThrough = 1`` lets a push into an
  empty FIFO appear at the pop side in the same cycle.

``idscp_arb_rr #(N)``
  ``clk_i, rst_ni, req_i[N], advance_i, gnt_o[N], gnt_idx_o``. Round-robin arbiter;
  ``gnt_o`` is one-hot (or zero without requests) and combinational from ``req_i``; the
  priority pointer moves past the granted requester when ``advance_i`` is high.

``idscp_arb_fixed #(N)``
  ``req_i[N], gnt_o[N], gnt_idx_o``. Fixed priority, index 0 highest.

``idscp_sync_2ff #(Width, ResetVal)``
  ``clk_i, rst_ni, d_i, q_o``. Two-flop level synchronizer for single bits or Gray-coded
  values, into the ``clk_i`` domain.

``idscp_rst_sync``
  ``clk_i, rst_ni, test_mode_i, rst_no``. Asynchronous assertion, synchronous release after
  two edges; in test mode the output is the input reset.

``idscp_pulse_sync``
  ``src_clk_i, src_rst_ni, src_pulse_i, dst_clk_i, dst_rst_ni, dst_pulse_o``. Toggle-based
  single-cycle pulse transfer; source pulses must be at least three destination cycles apart.

``idscp_cdc_handshake #(Width)``
  ``src_clk_i, src_rst_ni, src_valid_i, src_ready_o, src_data_i, dst_clk_i, dst_rst_ni,
  dst_valid_o, dst_ready_i, dst_data_o``. Four-phase request/acknowledge transfer of a held
  multi-bit value; one transfer at a time.

``idscp_clk_gate``
  ``clk_i, en_i, test_en_i, clk_o``. Latch-based integrated clock gate model (latch
  transparent while the clock is low).

``idscp_ram_1p #(Width, Depth)``
  ``clk_i, req_i, we_i, addr_i, wdata_i, rdata_o``. Single-port synchronous RAM: read data
  one cycle after a read request, held until the next read; a write does not change
  ``rdata_o``. No write mask: words are written whole (read-modify-write above it).

``idscp_ram_2p #(Width, Depth)``
  ``clk_i, rd_req_i, rd_addr_i, rd_data_o, wr_req_i, wr_addr_i, wr_data_i``. One read and one
  write port, synchronous; a read of the address being written returns the old data.
