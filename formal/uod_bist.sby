[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_bist_walk.v rtl/uod_bist_march.v rtl/uod_bist_list.v rtl/uod_bist.v formal/uod_bist_fv.sv --top uod_bist_fv
prep -top uod_bist_fv

[files]
rtl/uod_bist_walk.v ../rtl/uod_bist_walk.v
rtl/uod_bist_march.v ../rtl/uod_bist_march.v
rtl/uod_bist_list.v ../rtl/uod_bist_list.v
rtl/uod_bist.v ../rtl/uod_bist.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../rtl/include/uod_timing.vh
rtl/include/uod_regmap.vh ../rtl/include/uod_regmap.vh
formal/uod_bist_fv.sv ../formal/uod_bist_fv.sv
