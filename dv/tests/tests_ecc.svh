// -----------------------------------------------------------------------------
// tests_ecc.svh : top-level tests of data errors at the top level
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Selection
  // ===========================================================================
  task automatic run_ecc_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
