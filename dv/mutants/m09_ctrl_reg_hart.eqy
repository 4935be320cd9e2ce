# M09: the control core's register requests carry hart 1s (idscp_ctrl_mem_ports). Gold: the
# design; gate: the copy with the fault ({gold} and {gate} are filled in by run_mutants.py).
# Scope: idscp_top of bringup-min with the path from the fault to the peripheral crossbar
# flattened into it (the control core, its memory stage and ports, the crossbar's own logic)
# and every other module a black box. The boxes are the same modules in gold and gate, so an
# equivalence of this scope is one of the whole top. The request nets from the fault to the
# crossbar's port decode are not matched (they differ by design in the hart bits); every
# output and every matched net after them must be proved equal.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top idscp_top -G Config=1 -F {gold}/rtl/idscp.f
hierarchy -top idscp_top
blackbox =* =idscp_top %d =idscp_ctrl_core$* %d =idscp_ctrl_mem_stage$* %d =idscp_ctrl_mem_ports$* %d =idscp_periph_xbar$* %d
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top idscp_top -G Config=1 -F {gate}/rtl/idscp.f
hierarchy -top idscp_top
blackbox =* =idscp_top %d =idscp_ctrl_core$* %d =idscp_ctrl_mem_stage$* %d =idscp_ctrl_mem_ports$* %d =idscp_periph_xbar$* %d
flatten
opt_clean

[match *]
gold-nomatch *reg_req*
gate-nomatch *reg_req*
gold-nomatch rreq*
gate-nomatch rreq*
gold-nomatch u_periph_xbar.req_i*
gate-nomatch u_periph_xbar.req_i*

[strategy sat]
use sat
depth 5
