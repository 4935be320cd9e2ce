idscp_ctq_pkg.sv
idscp_ctq_store.sv
idscp_ctq_reader.sv
idscp_ctq_loader.sv
idscp_ctq_regs.sv
idscp_ctq.sv
