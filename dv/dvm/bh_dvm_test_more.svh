// =============================================================================
// bh_dvm_test_more.svh : further DVM node scenarios
// =============================================================================
// Included in the body of bh_dvm_test.

task automatic run_more_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
