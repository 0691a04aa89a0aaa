+incdir+rtl/include
rtl/uod_ecs_pace.v
rtl/uod_ecs.v
rtl/uod_trn.v
dv/sva/uod_ecs_sva.sv
dv/sva/uod_trn_sva.sv
dv/unit/uod_ecs_full_tb.sv
