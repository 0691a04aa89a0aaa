// ============================================================================
// uod_tests_rtab_race.sv : table races, resets and random flips
// ============================================================================

  task automatic test_rtab_ecs_lost();
    check_fail("not written");
  endtask

  task automatic test_rtab_wb_commit_race();
    check_fail("not written");
  endtask

  task automatic test_rtab_random_flips();
    check_fail("not written");
  endtask

  task automatic test_rtab_reset_reload();
    check_fail("not written");
  endtask

  task automatic test_rtab_reset_scrub();
    check_fail("not written");
  endtask

  task automatic test_rtab_scrub_sweep();
    check_fail("not written");
  endtask
