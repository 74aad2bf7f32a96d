// -----------------------------------------------------------------------------
// tests_arb.svh : top-level tests of arbitration and partition shares
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Selection
  // ===========================================================================
  task automatic run_arb_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
