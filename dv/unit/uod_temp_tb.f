+incdir+rtl/include
rtl/lib/uod_sync.v
rtl/uod_temp.v
dv/sva/uod_temp_sva.sv
dv/sva/uod_temp_fv_sva.sv
dv/unit/uod_temp_tb.sv
