  // RESET OF ONE EDGE WITH THE INTERRUPT UP
  // A pin alarm with ALARM enabled holds irq high until a reset of one edge, which clears
  // IRQ_STATUS and IRQ_ENABLE, so irq is low from the first cycle after it.
  task automatic test_reset_irq_high();
    longint      r;
    longint      latency;
    logic [31:0] value;

    tests_b.mission_reset(r);
    write_reg(REG_IRQ_ENABLE, lbist_tests_b::IRQ_ALARM);
    tests_b.glitch_mode_pin(lbist_tests_b::ATE_PIN_MODE, latency);
    check(irq === 1'b1, $sformatf("irq %b after the alarm", irq));
    // At least one cycle, as wait_cycles(0) still waits 1 ns and the reset would then miss
    // the middle of its cycle, where the monitor samples
    wait_cycles(1 + int'(tests_a.random_below(4)));
    check(irq === 1'b1, "irq fell before the reset");

    reset_dut(1, 1'b0);
    r = reset_release;
    for (int i = 0; i < 4; i++) begin
      check(irq === 1'b0, $sformatf("irq %b in cycle r + %0d", irq, i));
      wait_cycles(1);
    end
    read_reg(REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS %08h after the reset", value));
    read_reg(REG_IRQ_ENABLE, value);
    check(value == 0, $sformatf("IRQ_ENABLE %08h after the reset", value));
    check(irq === 1'b0, "irq after the reset");

    wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);
    tests_a.passing_run("run after the reset", tests_a.make_profile(3, 1, 2, 2));
  endtask

  // ABORT BEFORE THE CAPTURE PULSES
  // The access is the cycle before the first of two capture pulses, so the CUT still gets
  // that pulse and the exit sequence starts in place of the second.
  task automatic test_abort_before_capture();
    reset_dut(3, 1'b0);
    wait_cycles(30);
    tests_a.abort_run(lbist_tests::AT_CAPTURE, -1);
    tests_a.passing_run("run after the abort", tests_a.make_profile(3, 1, 2, 2));
  endtask

  // TEST SELECTION
  task automatic run_tests_corner(input string name, output bit known);
    known = 1'b1;
    case (name)
      "test_reset_irq_high": test_reset_irq_high();
      "test_abort_before_capture": test_abort_before_capture();
      default: known = 1'b0;
    endcase
  endtask
