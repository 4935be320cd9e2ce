# Proof of the CDC handshake with two free clocks: the protocol (harness fv_cdc_handshake,
# checker idscp_cdc_handshake_chk) with the request raised on the accepting edge and on the
# edge after it, and the source user's reset asserting at any time, also inside the setup
# window of a source edge (harness fv_cdc_handshake_rdc, checker idscp_cdc_handshake_rdc_chk).
[tasks]
same_edge
user_reset
user_reset_window

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
same_edge: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_cdc_handshake -G SrcUserReset=0 idscp_sync_2ff.sv idscp_cdc_handshake.sv idscp_cdc_handshake_chk.sv fv_cdc_handshake.sv
user_reset: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_cdc_handshake -G SrcUserReset=1 idscp_sync_2ff.sv idscp_cdc_handshake.sv idscp_cdc_handshake_chk.sv fv_cdc_handshake.sv
user_reset_window: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_cdc_handshake_rdc idscp_sync_2ff.sv idscp_cdc_handshake.sv idscp_cdc_handshake_rdc_chk.sv fv_cdc_handshake_rdc.sv
same_edge: prep -top fv_cdc_handshake
user_reset: prep -top fv_cdc_handshake
user_reset_window: prep -top fv_cdc_handshake_rdc

[files]
idscp_assert.svh ../../../rtl/common/idscp_assert.svh
idscp_sync_2ff.sv ../../../rtl/common/idscp_sync_2ff.sv
idscp_cdc_handshake.sv ../../../rtl/common/idscp_cdc_handshake.sv
idscp_cdc_handshake_chk.sv
fv_cdc_handshake.sv
idscp_cdc_handshake_rdc_chk.sv
fv_cdc_handshake_rdc.sv
