dv/sva/uod_cmd_sva.sv
dv/sva/uod_reg_sva.sv
dv/sva/uod_row_sva.sv
dv/sva/uod_row_rpr_sva.sv
dv/sva/uod_rtab_dec_sva.sv
dv/sva/uod_act_sva.sv
dv/sva/uod_enc_sva.sv
dv/sva/uod_dec_sva.sv
dv/sva/uod_rmw_sva.sv
dv/sva/uod_eccchk_sva.sv
dv/sva/uod_chk_fault_sva.sv
dv/sva/uod_ecs_sva.sv
dv/sva/uod_bist_sva.sv
dv/sva/uod_trn_sva.sv
dv/sva/uod_log_sva.sv
dv/sva/uod_ref_sva.sv
dv/sva/uod_mit_sva.sv
dv/sva/uod_formal_props_sva.sv
dv/sva/uod_temp_sva.sv
dv/sva/uod_temp_fv_sva.sv
dv/sva/uod_mit_bank_fv_sva.sv
dv/sva/uod_bist_fv_sva.sv
