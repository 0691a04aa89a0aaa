[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_ref_laneb.v formal/uod_ref_laneb_fv.sv --top uod_ref_laneb_fv
prep -top uod_ref_laneb_fv

[files]
rtl/uod_ref_laneb.v ../rtl/uod_ref_laneb.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../rtl/include/uod_timing.vh
formal/uod_ref_laneb_fv.sv ../formal/uod_ref_laneb_fv.sv
