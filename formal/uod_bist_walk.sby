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
prove: read_slang -I rtl/include rtl/uod_bist_walk.v formal/uod_bist_walk_fv.sv --top uod_bist_walk_fv
cover: read_slang -D WALK_SMALL -I rtl/include rtl/uod_bist_walk.v formal/uod_bist_walk_fv.sv --top uod_bist_walk_fv
prep -top uod_bist_walk_fv

[files]
rtl/uod_bist_walk.v ../rtl/uod_bist_walk.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
formal/uod_bist_walk_fv.sv ../formal/uod_bist_walk_fv.sv
