# router threads
set_thread_count $::env(PNR_ROUTE_CORES)
