[tasks]
prove
table
cover

[options]
prove: mode prove
prove: depth 1
table: mode prove
table: depth 1
cover: mode cover
cover: depth 1

[engines]
prove: smtbmc bitwuzla
table: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -I rtl/include rtl/uod_rtab_enc.v rtl/uod_rtab_dec.v formal/uod_rtab_dec_fv.sv --top uod_rtab_dec_fv
prove: prep -top uod_rtab_dec_fv
table: read_slang -I rtl/include rtl/uod_rtab_enc.v rtl/uod_rtab_dec.v formal/uod_rtab_dec_fv.sv --top uod_rtab_dec_table_fv
table: prep -top uod_rtab_dec_table_fv
cover: read_slang -I rtl/include rtl/uod_rtab_enc.v rtl/uod_rtab_dec.v formal/uod_rtab_dec_fv.sv --top uod_rtab_dec_fv
cover: prep -top uod_rtab_dec_fv

[files]
rtl/uod_rtab_enc.v ../rtl/uod_rtab_enc.v
rtl/uod_rtab_dec.v ../rtl/uod_rtab_dec.v
rtl/include/uod_rtab.vh ../rtl/include/uod_rtab.vh
formal/uod_rtab_dec_fv.sv ../formal/uod_rtab_dec_fv.sv
