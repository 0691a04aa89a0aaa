[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/uod_ecs_pace.v rtl/uod_ecs.v formal/uod_ecs_fv.sv --top uod_ecs_fv
prep -top uod_ecs_fv

[files]
rtl/uod_ecs_pace.v ../rtl/uod_ecs_pace.v
rtl/uod_ecs.v ../rtl/uod_ecs.v
rtl/include/uod_geom.vh ../rtl/include/uod_geom.vh
rtl/include/uod_ops.vh ../rtl/include/uod_ops.vh
rtl/include/uod_timing.vh ../rtl/include/uod_timing.vh
formal/uod_ecs_fv.sv ../formal/uod_ecs_fv.sv
