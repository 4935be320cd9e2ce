idscp_emu_pkg.sv
idscp_emu_capture.sv
idscp_emu_alloc.sv
idscp_emu_regs.sv
idscp_emu.sv
