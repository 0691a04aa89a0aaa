-f rtl/uod.f
-f dv/sva.f
+incdir+rtl/include
+incdir+dv/tests
+incdir+dv/tb
dv/tb/uod_array_model.sv
dv/tb/uod_fuse_model.sv
dv/tb/uod_alert_monitor.sv
dv/tb/uod_known_monitor.sv
dv/tb/uod_ref_model.sv
dv/tb/uod_chk_monitor.sv
dv/tb/uod_scoreboard.sv
dv/tb/uod_host_bfm.sv
dv/tb/tb_top.sv
