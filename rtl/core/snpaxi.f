rtl/core/chx_snoop_credit.v
rtl/core/chx_snoop_slots.v
rtl/core/chx_snoop.v
rtl/core/chx_axi_rdata.v
rtl/core/chx_axi_rdq.v
rtl/core/chx_axi_wbq.v
rtl/core/chx_axi_mgr.v
rtl/core/chx_line_map.v
