+incdir+rtl/include
rtl/lib/uod_ram_1r1w.v
rtl/uod_rtab_enc.v
rtl/uod_rtab_dec.v
dv/sva/uod_rtab_dec_sva.sv
dv/unit/uod_rtab_tb.sv
