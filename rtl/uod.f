+incdir+rtl/include
rtl/lib/uod_rst_sync.v
rtl/lib/uod_sync.v
rtl/lib/uod_ram_1r1w.v
rtl/uod_cmd_spacing.v
rtl/uod_cmd_viol.v
rtl/uod_cmd.v
rtl/uod_reg_time.v
rtl/uod_reg_ecc.v
rtl/uod_reg_maint.v
rtl/uod_reg_log.v
rtl/uod_reg_temp.v
rtl/uod_reg_rtab.v
rtl/uod_reg_bist.v
rtl/uod_reg.v
rtl/uod_rtab_enc.v
rtl/uod_rtab_dec.v
rtl/uod_row_tab.v
rtl/uod_row_rpr.v
rtl/uod_row.v
rtl/uod_enc.v
rtl/uod_dec.v
rtl/uod_rmw.v
rtl/uod_eccchk.v
rtl/uod_ecs_pace.v
rtl/uod_ecs.v
rtl/uod_trn.v
rtl/uod_log.v
rtl/uod_ref_credit.v
rtl/uod_ref_slot.v
rtl/uod_ref_laneb.v
rtl/uod_ref.v
rtl/uod_temp.v
rtl/uod_act.v
rtl/uod_mit_bank.v
rtl/uod_mit_pick.v
rtl/uod_mit_alert.v
rtl/uod_mit.v
rtl/uod_bist_walk.v
rtl/uod_bist_march.v
rtl/uod_bist_list.v
rtl/uod_bist.v
rtl/uod_top.v
