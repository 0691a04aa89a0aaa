+incdir+rtl/include
rtl/uod_bist_walk.v
rtl/uod_bist_march.v
rtl/uod_bist_list.v
rtl/uod_bist.v
dv/sva/uod_bist_sva.sv
dv/sva/uod_bist_fv_sva.sv
dv/unit/uod_bist_tb.sv
