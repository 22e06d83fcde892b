// ============================================================================
// bmj_ram_1r1w_names.svh
// RAM wrapper's read-valid flag at its RTL name
// ============================================================================

// Placed inside the netlist shell of bmj_ram_1r1w, ahead of the netlist
// of bmj_ram_1r1w_observe, whose extra port drives the flag.

  logic hold_read_valid;

  // Labels copy the RTL's hierarchy, which the testbench reads
  // verilog_lint: waive generate-label-prefix
  if (1) begin : g_macros
    // verilog_lint: waive generate-label-prefix
    if (1) begin : u_out
      if (1) begin : g_hold
        logic read_valid_s1;
        assign read_valid_s1 = hold_read_valid;
      end
    end
  end
