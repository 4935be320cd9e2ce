# idscp_tcm_port_mux has no configuration parameter: it is laid out with its defaults.
export VERILOG_TOP_PARAMS =
# Its 555 ports need a die perimeter of about 53 um at the pin pitch of M4 and M5; at the
# default utilization its cells give 46 um, so the core is made larger (the logic is a few
# hundred cells).
export CORE_UTILIZATION = 20
