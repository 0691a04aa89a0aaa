+incdir+rtl/include
rtl/uod_enc.v
rtl/uod_dec.v
rtl/uod_rmw.v
rtl/uod_eccchk.v
rtl/uod_log.v
rtl/uod_reg_ecc.v
dv/sva/uod_enc_sva.sv
dv/sva/uod_dec_sva.sv
dv/sva/uod_rmw_sva.sv
dv/sva/uod_eccchk_sva.sv
dv/sva/uod_log_sva.sv
dv/unit/uod_datapath_tb.sv
