// -----------------------------------------------------------------------------
// tests_merge.svh : top-level tests of secondary merges and GO-I re-issue
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Selection
  // ===========================================================================
  task automatic run_merge_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
