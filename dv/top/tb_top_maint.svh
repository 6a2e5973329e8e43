// ============================================================================
// tb_top_maint.svh : Maintenance tests of the top-level testbench
// ============================================================================

  task automatic run_maint_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
