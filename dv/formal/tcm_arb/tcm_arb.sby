# Proof of the TCM bank arbiter (idscp_tcm_arb): its own assertions and the rules and bounds
# of its checker idscp_tcm_arb_chk (bound by idscp_tcm_arb_bind). itcm: the ITCM arbiter
# (three fixed, two compute requesters) and dtcm: one bank with two fixed and one compute
# requester, both without block accesses and with a free busy input (harness fv_tcm_arb);
# pair: the two DTCM bank arbiters with block accesses, the pair grant and hold of the TCM
# page and busy from the banks' pending writes and zero fill (harness fv_tcm_arb_pair).
[tasks]
itcm
dtcm
pair

[options]
mode prove

[engines]
abc pdr

[script]
itcm: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_tcm_arb -G NumHigh=3 -G NumCmp=2 idscp_tcm_pkg.sv idscp_arb_fixed.sv idscp_arb_rr.sv idscp_tcm_arb.sv idscp_tcm_arb_chk.sv idscp_tcm_arb_bind.sv fv_tcm_arb.sv
dtcm: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_tcm_arb -G NumHigh=2 -G NumCmp=1 idscp_tcm_pkg.sv idscp_arb_fixed.sv idscp_arb_rr.sv idscp_tcm_arb.sv idscp_tcm_arb_chk.sv idscp_tcm_arb_bind.sv fv_tcm_arb.sv
pair: read_slang -D SYNTHESIS -D FORMAL -I . --top fv_tcm_arb_pair idscp_tcm_pkg.sv idscp_arb_fixed.sv idscp_arb_rr.sv idscp_tcm_arb.sv idscp_tcm_arb_chk.sv idscp_tcm_arb_bind.sv fv_tcm_arb_pair.sv
itcm: prep -top fv_tcm_arb
dtcm: prep -top fv_tcm_arb
pair: prep -top fv_tcm_arb_pair

[files]
idscp_assert.svh ../../../rtl/common/idscp_assert.svh
idscp_tcm_pkg.sv ../../../rtl/tcm/idscp_tcm_pkg.sv
idscp_arb_fixed.sv ../../../rtl/common/idscp_arb_fixed.sv
idscp_arb_rr.sv ../../../rtl/common/idscp_arb_rr.sv
idscp_tcm_arb.sv ../../../rtl/tcm/idscp_tcm_arb.sv
idscp_tcm_arb_chk.sv
idscp_tcm_arb_bind.sv
fv_tcm_arb.sv
fv_tcm_arb_pair.sv
