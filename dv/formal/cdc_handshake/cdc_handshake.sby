# Proof of the CDC handshake (harness fv_cdc_handshake, checker idscp_cdc_handshake_chk) with
# two free clocks, with the request raised on the accepting edge and on the edge after it.
[tasks]
same_edge
user_reset

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
same_edge: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_cdc_handshake -G SrcUserReset=0 idscp_sync_2ff.sv idscp_cdc_handshake.sv idscp_cdc_handshake_chk.sv fv_cdc_handshake.sv
user_reset: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_cdc_handshake -G SrcUserReset=1 idscp_sync_2ff.sv idscp_cdc_handshake.sv idscp_cdc_handshake_chk.sv fv_cdc_handshake.sv
prep -top fv_cdc_handshake

[files]
idscp_assert.svh ../../../rtl/common/idscp_assert.svh
idscp_sync_2ff.sv ../../../rtl/common/idscp_sync_2ff.sv
idscp_cdc_handshake.sv ../../../rtl/common/idscp_cdc_handshake.sv
idscp_cdc_handshake_chk.sv
fv_cdc_handshake.sv
