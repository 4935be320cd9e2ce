# idscp_sync_2ff_tmr is laid out as the top level instantiates it (the fetch-enable
# synchronizer: Width 1, reset value 0, its defaults).
export VERILOG_TOP_PARAMS =
# Its ten cells fill a core of 2 um2 at the default utilization, in which detailed placement
# finds no legal site for the last flops: a fixed core of 100 um2 instead (the utilization
# setting, which the flow would take first, is cleared).
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 12 12
export CORE_AREA        = 1 1 11 11
