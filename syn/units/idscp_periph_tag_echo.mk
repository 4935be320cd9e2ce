# idscp_periph_tag_echo has no configuration parameter: it is laid out as the top level
# instantiates it.
export VERILOG_TOP_PARAMS =
