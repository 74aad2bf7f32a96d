// -----------------------------------------------------------------------------
// tests_evict.svh : top-level tests of eviction, pull and snoop data
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Selection
  // ===========================================================================
  task automatic run_evict_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
