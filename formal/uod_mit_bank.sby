[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_mit_pick.v rtl/uod_mit_bank.v dv/sva/uod_mit_bank_fv_sva.sv formal/uod_mit_bank_fv.sv --top uod_mit_bank_fv
prep -top uod_mit_bank_fv
chformal -assert2assume uod_mit_bank_fv/dut.u_bank_fv_sva.mit_nrr_in_*
select -assert-count 5 uod_mit_bank_fv/dut.u_bank_fv_sva.mit_nrr_in_* r:FLAVOR=assume %i
prove: select -assert-count 20 t:$check r:FLAVOR=assert %i

[files]
rtl/uod_mit_pick.v ../rtl/uod_mit_pick.v
rtl/uod_mit_bank.v ../rtl/uod_mit_bank.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../rtl/include/uod_timing.vh
dv/sva/uod_mit_bank_fv_sva.sv ../dv/sva/uod_mit_bank_fv_sva.sv
formal/uod_mit_bank_fv.sv ../formal/uod_mit_bank_fv.sv
