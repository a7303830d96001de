[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL chx_ecc_enc.v chx_ecc_dec.v chx_ecc72_enc.v chx_ecc72_fold.v chx_ecc72_dec.v fv_ecc.sv --top fv_ecc
prep -top fv_ecc

[files]
rtl/chx_defines.vh
rtl/chx_hsiao.vh
rtl/chx_hsiao72.vh
rtl/core/chx_ecc_enc.v
rtl/core/chx_ecc_dec.v
rtl/shell/chx_ecc72_enc.v
rtl/shell/chx_ecc72_fold.v
rtl/shell/chx_ecc72_dec.v
dv/formal/ecc/fv_ecc.sv
