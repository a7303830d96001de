rtl/core/chx_tracker_first.v
rtl/core/chx_tracker_arb.v
rtl/core/chx_tracker_port.v
rtl/core/chx_excl_mon.v
rtl/core/chx_tracker_check.v
rtl/core/chx_tracker_pool.v
rtl/core/chx_tracker_look.v
rtl/core/chx_tracker.v
