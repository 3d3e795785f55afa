// ============================================================================
// tb_cases_loop.svh
// Top-level cases of fetch order and the loop buffer
// ============================================================================

  task automatic run_loop_case(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
