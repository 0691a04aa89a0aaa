[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_cmd_spacing.v rtl/uod_cmd_viol.v rtl/uod_cmd.v formal/uod_cmd_fv.sv --top uod_cmd_fv
prep -top uod_cmd_fv

[files]
rtl/uod_cmd_spacing.v ../rtl/uod_cmd_spacing.v
rtl/uod_cmd_viol.v ../rtl/uod_cmd_viol.v
rtl/uod_cmd.v ../rtl/uod_cmd.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../rtl/include/uod_timing.vh
formal/uod_cmd_fv.sv ../formal/uod_cmd_fv.sv
