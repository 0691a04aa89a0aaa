// ============================================================================
// uod_tests_rtab.sv : protected hard-repair table
// ============================================================================

  task automatic test_rtab_code_table();
    check_fail("not written");
  endtask

  task automatic test_rtab_act_double();
    check_fail("not written");
  endtask

  task automatic test_rtab_reset_slow_fuse();
    check_fail("not written");
  endtask

  task automatic test_rtab_reload_traffic();
    check_fail("not written");
  endtask

  task automatic test_rtab_regs();
    check_fail("not written");
  endtask

  task automatic test_rtab_nrr_lost();
    check_fail("not written");
  endtask

  task automatic test_rtab_reload_map();
    check_fail("not written");
  endtask
