[tasks]
prove
arith
cover

[options]
prove: mode prove
arith: mode prove
arith: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
arith: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/lib/uod_sync.v rtl/uod_temp.v dv/sva/uod_temp_fv_sva.sv formal/uod_temp_fv.sv --top uod_temp_fv
prep -top uod_temp_fv
prove: chformal -assert -remove uod_temp_fv/dut.u_temp_fv_sva.temp_cand_* uod_temp_fv/dut.u_temp_fv_sva.temp_set_*
prove: select -assert-count 12 t:$check r:FLAVOR=assert %i
arith: chformal -assert -remove uod_temp_fv/* uod_temp_fv/dut.u_temp_fv_sva.temp_cand_* uod_temp_fv/dut.u_temp_fv_sva.temp_set_* %u %d
arith: select -assert-count 6 t:$check r:FLAVOR=assert %i

[files]
rtl/lib/uod_sync.v ../rtl/lib/uod_sync.v
rtl/uod_temp.v ../rtl/uod_temp.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_regmap.vh ../rtl/include/uod_regmap.vh
dv/sva/uod_temp_fv_sva.sv ../dv/sva/uod_temp_fv_sva.sv
formal/uod_temp_fv.sv ../formal/uod_temp_fv.sv
