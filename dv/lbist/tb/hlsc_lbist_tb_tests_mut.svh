  // LONGEST CUT RESET
  // The entry raises CUT_RST_CYCLES to 255, the top of its range, where the reset counter
  // is loaded with all ones. The exit sequences of the reset and of a run must both end.
  localparam int CUT_RST_LIMIT = 255;

  task automatic test_exit_rst_limit();
    logic [31:0] widths;

    check(CUT_RST_CYCLES == CUT_RST_LIMIT,
          $sformatf("CUT_RST_CYCLES %0d, the entry sets %0d", CUT_RST_CYCLES, CUT_RST_LIMIT));
    reset_dut(3, 1'b0);
    tests_a.check_reset_exit("reset", reset_release);
    read_reg(REG_WIDTHS, widths);
    check(widths[31:24] == 8'(CUT_RST_CYCLES),
          $sformatf("WIDTHS.CUT_RST_CYCLES %0d, %0d expected", widths[31:24], CUT_RST_CYCLES));
    passing_run("longest CUT reset", tests_a.make_profile(6, 1, 2, 2));
  endtask

  // TEST SELECTION
  task automatic run_tests_mut(input string name, output bit known);
    known = 1'b1;
    case (name)
      "test_exit_rst_limit": test_exit_rst_limit();
      default: known = 1'b0;
    endcase
  endtask
