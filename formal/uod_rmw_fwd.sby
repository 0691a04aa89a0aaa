[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_rmw.v formal/uod_rmw_fwd_fv.sv --top uod_rmw_fwd_fv
prep -top uod_rmw_fwd_fv

[files]
rtl/uod_rmw.v ../rtl/uod_rmw.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_pipe.vh ../rtl/include/uod_pipe.vh
rtl/include/uod_hmatrix.vh ../rtl/include/uod_hmatrix.vh
formal/uod_rmw_fwd_fv.sv ../formal/uod_rmw_fwd_fv.sv
