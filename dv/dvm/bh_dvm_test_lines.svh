// =============================================================================
// bh_dvm_test_lines.svh : DVM node scenarios for line coverage
// =============================================================================
// Included in the body of bh_dvm_test.

task automatic run_line_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
