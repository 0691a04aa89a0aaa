+incdir+rtl/include
rtl/lib/uod_rst_sync.v
rtl/lib/uod_ram_1r1w.v
rtl/uod_rtab_enc.v
rtl/uod_rtab_dec.v
rtl/uod_row_tab.v
rtl/uod_row_rpr.v
rtl/uod_row.v
rtl/uod_act.v
dv/sva/uod_row_sva.sv
dv/sva/uod_row_rpr_sva.sv
dv/sva/uod_act_sva.sv
dv/unit/uod_row_tb.sv
