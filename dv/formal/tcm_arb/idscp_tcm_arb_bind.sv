// Binds the TCM bank arbiter's checker (the bounds proved by the formal harness) to every
// idscp_tcm_arb of a testbench that lists this file; rsv_q is the arbiter's reservation
// register, connected by its relative name.
bind idscp_tcm_arb idscp_tcm_arb_chk #(
    .NumHigh(NumHigh),
    .NumCmp (NumCmp),
    .PairEn (PairEn)
) u_tcm_arb_chk (.*);
