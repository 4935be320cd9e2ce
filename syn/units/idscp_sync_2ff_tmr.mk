# idscp_sync_2ff_tmr is laid out as the top level instantiates it (the fetch-enable
# synchronizer: Width 1, reset value 0, its defaults).
export VERILOG_TOP_PARAMS =
