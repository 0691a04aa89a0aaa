+incdir+rtl/include
rtl/uod_cmd_spacing.v
rtl/uod_cmd_viol.v
rtl/uod_cmd.v
rtl/uod_reg_time.v
rtl/uod_reg_ecc.v
rtl/uod_reg_maint.v
rtl/uod_reg_log.v
rtl/uod_reg_temp.v
rtl/uod_reg_rtab.v
rtl/uod_reg_bist.v
rtl/uod_reg.v
dv/sva/uod_cmd_sva.sv
dv/sva/uod_reg_sva.sv
dv/unit/uod_cmd_tb.sv
