[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_enc.v rtl/uod_eccchk.v formal/uod_eccchk_wr_fv.sv --top uod_eccchk_wr_fv
prep -top uod_eccchk_wr_fv

[files]
rtl/uod_enc.v ../rtl/uod_enc.v
rtl/uod_eccchk.v ../rtl/uod_eccchk.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_hmatrix.vh ../rtl/include/uod_hmatrix.vh
formal/uod_eccchk_wr_fv.sv ../formal/uod_eccchk_wr_fv.sv
