// ============================================================================
// tb_cases_delivery.svh
// Top-level cases of decode, sequencer and cache repairs
// ============================================================================

  task automatic run_delivery_case(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
