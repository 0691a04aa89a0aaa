+incdir+rtl/include
rtl/uod_mit_pick.v
rtl/uod_mit_bank.v
rtl/uod_mit_alert.v
rtl/uod_mit.v
rtl/lib/uod_sync.v
rtl/uod_temp.v
dv/sva/uod_mit_sva.sv
dv/sva/uod_mit_bank_fv_sva.sv
dv/sva/uod_temp_fv_sva.sv
dv/unit/uod_mit_tb.sv
