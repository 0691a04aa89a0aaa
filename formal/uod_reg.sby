[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_reg_time.v rtl/uod_reg_ecc.v rtl/uod_reg_maint.v rtl/uod_reg_log.v rtl/uod_reg_temp.v rtl/uod_reg_rtab.v rtl/uod_reg_bist.v rtl/uod_reg.v formal/uod_reg_fv.sv --top uod_reg_fv
prep -top uod_reg_fv

[files]
rtl/uod_reg.v ../rtl/uod_reg.v
rtl/uod_reg_time.v ../rtl/uod_reg_time.v
rtl/uod_reg_ecc.v ../rtl/uod_reg_ecc.v
rtl/uod_reg_maint.v ../rtl/uod_reg_maint.v
rtl/uod_reg_log.v ../rtl/uod_reg_log.v
rtl/uod_reg_temp.v ../rtl/uod_reg_temp.v
rtl/uod_reg_rtab.v ../rtl/uod_reg_rtab.v
rtl/uod_reg_bist.v ../rtl/uod_reg_bist.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../rtl/include/uod_timing.vh
rtl/include/uod_regmap.vh ../rtl/include/uod_regmap.vh
rtl/include/uod_reg_access.vh ../rtl/include/uod_reg_access.vh
formal/uod_reg_fv.sv ../formal/uod_reg_fv.sv
