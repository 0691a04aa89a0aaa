[tasks]
prove
prove_short
bmc_short
cover_short

[options]
prove: mode prove
prove_short: mode prove
bmc_short: mode bmc
bmc_short: depth 200
cover_short: mode cover
cover_short: depth 24

[engines]
prove: abc pdr
prove_short: abc pdr
bmc_short: abc bmc3
cover_short: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_ref_slot.v rtl/uod_ref_laneb.v formal/uod_ref_window_fv.sv --top uod_ref_window_fv
prep -top uod_ref_window_fv

# The short tasks start the counter sweep in its done state
prove_short: connect -port $driver$u_laneb.ref_init_state AD 2'b11
prove_short: connect -port $driver$u_laneb.ref_init_done AD 1'b1
bmc_short: connect -port $driver$u_laneb.ref_init_state AD 2'b11
bmc_short: connect -port $driver$u_laneb.ref_init_done AD 1'b1
cover_short: connect -port $driver$u_laneb.ref_init_state AD 2'b11
cover_short: connect -port $driver$u_laneb.ref_init_done AD 1'b1

# ABC takes no undefined constants
prove: flatten
prove: techmap
prove: setundef -anyseq
prove_short: flatten
prove_short: techmap
prove_short: setundef -anyseq
bmc_short: flatten
bmc_short: techmap
bmc_short: setundef -anyseq

[files]
rtl/uod_ref_slot.v ../../rtl/uod_ref_slot.v
rtl/uod_ref_laneb.v ../../rtl/uod_ref_laneb.v
rtl/include/uod_geom.vh ../../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../../rtl/include/uod_timing.vh
formal/uod_ref_window_fv.sv ../uod_ref_window_fv.sv
