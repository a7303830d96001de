rtl/core/chx_ecc_enc.v
rtl/core/chx_ecc_dec.v
rtl/core/chx_plru.v
rtl/core/chx_tag_array.v
rtl/core/chx_sf_quar.v
rtl/core/chx_sf_decide.v
rtl/core/chx_sf_pipe.v
rtl/core/chx_scrub.v
rtl/core/chx_ingress_grant.v
rtl/core/chx_ingress_urgent.v
rtl/core/chx_ingress_pick.v
rtl/core/chx_ingress.v
