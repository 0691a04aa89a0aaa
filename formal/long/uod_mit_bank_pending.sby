[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_mit_pick.v rtl/uod_mit_bank.v dv/sva/uod_mit_bank_fv_sva.sv formal/uod_mit_bank_fv.sv --top uod_mit_bank_fv
prep -top uod_mit_bank_fv
chformal -assert2assume uod_mit_bank_fv/dut.u_bank_fv_sva.mit_nrr_in_*
select -assert-count 5 uod_mit_bank_fv/dut.u_bank_fv_sva.mit_nrr_in_* r:FLAVOR=assume %i
chformal -assert -remove uod_mit_bank_fv/* uod_mit_bank_fv/dut.u_bank_fv_sva.mit_nrr_pending_step %d
select -assert-count 1 t:$check r:FLAVOR=assert %i

[files]
rtl/uod_mit_pick.v ../../rtl/uod_mit_pick.v
rtl/uod_mit_bank.v ../../rtl/uod_mit_bank.v
rtl/include/uod_geom.vh ../../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../../rtl/include/uod_timing.vh
dv/sva/uod_mit_bank_fv_sva.sv ../../dv/sva/uod_mit_bank_fv_sva.sv
formal/uod_mit_bank_fv.sv ../../formal/uod_mit_bank_fv.sv
