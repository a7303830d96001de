-f rtl/chx_core.f
rtl/ram/chx_ram_sp_256x256.v
rtl/ram/chx_tag_ram.v
rtl/shell/chx_lockstep_tap.v
rtl/shell/chx_lockstep_cmp.v
rtl/shell/chx_lockstep_events.v
rtl/shell/chx_port_buf.v
rtl/shell/chx_fault_mgr_ledger.v
rtl/shell/chx_fault_mgr.v
rtl/shell/chx_fault_inject.v
rtl/shell/chx_lockstep.v
rtl/shell/chx_regs_logs.v
rtl/shell/chx_regs.v
rtl/shell/chx_slice.v
rtl/shell/chx_hn.v
