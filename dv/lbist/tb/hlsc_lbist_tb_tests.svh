  // The tests are methods of a class, so that Verilator builds each helper once
  class lbist_tests;

    // RANDOM NUMBERS
    // A bench generator, so both simulators draw the same profiles, seeds and faults
    int unsigned rng_state = 32'h1234_5678;

    function int unsigned next_random();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction

    function int unsigned random_below(input int unsigned limit);
      return next_random() % limit;
    endfunction

    function logic [31:0] random_seed();
      logic [31:0] value;
      do value = next_random(); while (value == 0);
      return value;
    endfunction

    // PROFILES
    function profile_t make_profile(input int unsigned patterns,
                                    input int unsigned shift_div,
                                    input int unsigned se_settle,
                                    input int unsigned pulses);
      profile_t profile;
      profile.patterns = patterns;
      profile.shift_div = shift_div;
      profile.se_settle = se_settle;
      profile.pulses = pulses;
      profile.seed = random_seed();
      return profile;
    endfunction

    function string profile_text(input profile_t profile);
      return $sformatf("P %0d D %0d S %0d C %0d seed %08h", profile.patterns, profile.shift_div,
                       profile.se_settle, profile.pulses, profile.seed);
    endfunction

    function logic [31:0] model_signature(input profile_t profile);
      return lbist_ref_run(int'(profile.seed), profile.patterns, profile.shift_div,
                           profile.se_settle, profile.pulses);
    endfunction

    function longint model_run_cycles(input profile_t profile);
      return lbist_ref_run_cycles(profile.patterns, profile.shift_div, profile.se_settle,
                                  profile.pulses);
    endfunction

    // Start of load l of a run whose first cycle is a
    function longint load_start(input profile_t profile, input longint a,
                                input int unsigned load);
      return a + profile.se_settle +
          longint'(load) * lbist_ref_period(profile.shift_div, profile.se_settle, profile.pulses);
    endfunction

    // Cycle after the last shift edge of load P, e0 of a complete run
    function longint run_exit(input profile_t profile, input longint a);
      return load_start(profile, a, profile.patterns) + CHAIN_LEN * profile.shift_div;
    endfunction

    function void fault_both(input int kind, input int node_index);
      u_cut.set_fault(kind, node_index);
      lbist_ref_set_fault(kind, node_index);
    endfunction

    // STATUS
    task expect_status(input string label, input bit busy, input bit done,
                       input logic [1:0] result, input int unsigned cause,
                       input int phase = -1);
      logic [31:0] status;
      read_status(status);
      check(status_busy(status) == busy,
            $sformatf("%s: STATUS.BUSY %0d", label, status_busy(status)));
      check(status_done(status) == done,
            $sformatf("%s: STATUS.DONE %0d", label, status_done(status)));
      check(status_result(status) == result,
            $sformatf("%s: STATUS.RESULT %b, %b expected", label, status_result(status), result));
      check(status_cause(status) == cause,
            $sformatf("%s: STATUS.CAUSE %s, %s expected", label, cause_name(status_cause(status)),
                      cause_name(cause)));
      if (phase >= 0)
        check(status_phase(status) == phase,
              $sformatf("%s: STATUS.PHASE %0d, %0d expected", label, status_phase(status), phase));
    endtask

    // Read of STATUS whose access phase falls in cycle at
    task status_at(input longint at, output logic [31:0] status);
      check(longint'(cycle) < at, $sformatf("STATUS read for cycle %0d set up too late", at));
      wait_until(at - 1);
      read_status(status);
      check(last_access == at, $sformatf("STATUS read in cycle %0d, %0d planned", last_access, at));
    endtask

    task phase_at(input string label, input longint at, input int unsigned phase);
      logic [31:0] status;
      status_at(at, status);
      check(status_phase(status) == phase,
            $sformatf("%s: STATUS.PHASE %0d in cycle %0d, %0d expected", label,
                      status_phase(status), at, phase));
      check(status_busy(status), $sformatf("%s: STATUS.BUSY low in cycle %0d", label, at));
      check(status_cause(status) == CAUSE_RUNNING,
            $sformatf("%s: STATUS.CAUSE %s during the run", label,
                      cause_name(status_cause(status))));
    endtask

    // Write of CTRL.ABORT whose access phase falls in cycle at
    task abort_at(input longint at, output bit err);
      check(longint'(cycle) < at, $sformatf("abort for cycle %0d set up too late", at));
      wait_until(at - 1);
      apb_write(REG_CTRL, CTRL_ABORT, err);
      check(last_access == at, $sformatf("abort in cycle %0d, %0d planned", last_access, at));
    endtask

    // RUN CHECKS
    // The figures measured by the monitor against the model's formulas, for a run that went
    // through all its patterns
    function void check_complete_run(input string label, input profile_t profile,
                                     input longint a);
      longint period;
      period = lbist_ref_period(profile.shift_div, profile.se_settle, profile.pulses);
      check(u_mon.run_start == a, $sformatf("%s: monitor saw the run start in %0d, not %0d", label,
                                            u_mon.run_start, a));
      check(!u_mon.run_aborted && !u_mon.run_interrupted, $sformatf("%s: run cut short", label));
      check(u_mon.loads == profile.patterns + 1,
            $sformatf("%s: %0d loads, %0d expected", label, u_mon.loads, profile.patterns + 1));
      check(u_mon.windows == profile.patterns,
            $sformatf("%s: %0d capture windows", label, u_mon.windows));
      check(u_mon.shifts == longint'(profile.patterns + 1) * CHAIN_LEN,
            $sformatf("%s: %0d shift edges", label, u_mon.shifts));
      check(u_mon.captures == longint'(profile.patterns) * profile.pulses,
            $sformatf("%s: %0d capture edges", label, u_mon.captures));
      if (profile.patterns > 1)
        check(u_mon.period_min == period && u_mon.period_max == period,
              $sformatf("%s: pattern period %0d to %0d, model %0d", label, u_mon.period_min,
                        u_mon.period_max, period));
      else
        check(u_mon.period_first == period,
              $sformatf("%s: pattern period %0d, model %0d", label, u_mon.period_first, period));
      check(u_mon.latency == lbist_ref_result_latency(profile.se_settle),
            $sformatf("%s: result latency %0d, model %0d", label, u_mon.latency,
                      lbist_ref_result_latency(profile.se_settle)));
      check(u_mon.run_length == model_run_cycles(profile),
            $sformatf("%s: run of %0d cycles, model %0d", label, u_mon.run_length,
                      model_run_cycles(profile)));
      check(u_mon.exit_start == run_exit(profile, a),
            $sformatf("%s: exit sequence from %0d, %0d expected", label, u_mon.exit_start,
                      run_exit(profile, a)));
      check(u_mon.exit_reset_edges == CUT_RST_CYCLES + 1,
            $sformatf("%s: %0d CUT reset edges", label, u_mon.exit_reset_edges));
    endfunction

    // Result and signature once lbist_done is up
    task check_outcome(input string label, input int unsigned cause,
                       input logic [31:0] signature, input bit keyon = 1'b0,
                       input bit whole_run = 1'b1);
      logic [31:0] value;
      logic [1:0]  result;
      result = cause == CAUSE_PASS ? RESULT_PASS : RESULT_FAIL;
      check(lbist_done === 1'b1, $sformatf("%s: lbist_done low", label));
      check(lbist_result === result, $sformatf("%s: lbist_result %b", label, lbist_result));
      expect_status(label, 1'b0, 1'b1, result, cause, PHASE_IDLE);
      read_status(value);
      check(status_keyon(value) == keyon, $sformatf("%s: STATUS.KEYON %0d", label,
                                                    status_keyon(value)));
      if (whole_run) begin
        read_reg(REG_SIGNATURE, value);
        check(value == signature, $sformatf("%s: SIGNATURE %08h, model %08h", label, value,
                                            signature));
      end
    endtask

    // One software run from START to the outcome. The cycle of lbist_done is checked against
    // the model's run length.
    task software_run(input string label, input profile_t profile,
                      input logic [31:0] expect_value, input int unsigned cause,
                      input logic [31:0] signature);
      longint x;
      longint a;
      longint d;
      logic [31:0] progress;
      logic [31:0] value;
      start_run(profile, expect_value, x);
      a = x + 2;
      d = a + model_run_cycles(profile);

      // The init sets the MISR to all ones, and no sample reaches it before load 1
      read_reg(REG_SIGNATURE, value);
      check(last_access == a && value == MISR_ONES,
            $sformatf("%s: SIGNATURE %08h in cycle %0d, all ones in a = %0d", label, value,
                      last_access, a));
      check(lbist_done === 1'b0, $sformatf("%s: lbist_done %b after the start", label,
                                           lbist_done));
      read_status(value);
      check(status_busy(value) && !status_done(value) && !status_keyon(value) &&
            status_cause(value) == CAUSE_RUNNING && status_result(value) == RESULT_FAIL,
            $sformatf("%s: STATUS %08h in cycle a + 2", label, value));
      wait_done(model_run_cycles(profile) + 200);
      check(longint'(cycle) == d, $sformatf("%s: lbist_done rose in cycle %0d, %0d expected", label,
                                            cycle, d));
      check_outcome(label, cause, signature);
      read_reg(REG_PROGRESS, progress);
      check(progress == profile.patterns, $sformatf("%s: PROGRESS %0d", label, progress));
      check_complete_run(label, profile, a);
    endtask

    // A passing run whose signature and expected value come from the model
    task passing_run(input string label, input profile_t profile);
      logic [31:0] signature;
      signature = model_signature(profile);
      check(lbist_ref_run_unknown() == 0, $sformatf("%s: model signature unknown", label));
      $display("cycle %0d: %s, %s, signature %08h", cycle, label, profile_text(profile), signature);
      software_run(label, profile, signature, CAUSE_PASS, signature);
    endtask

    // KEY-ON
    task test_keyon_default();
      logic [31:0] signature;
      longint      r;
      longint      length;
      real         ms;
      logic [31:0] progress;
      profile_t    profile;

      signature = lbist_ref_keyon_signature();
      check(lbist_ref_run_unknown() == 0, "key-on signature unknown to the model");
      check(signature == TB_KEYON_EXPECT,
            $sformatf("key-on signature %08h from the model, %08h in the key-on include", signature,
                      TB_KEYON_EXPECT));
      check(TB_KEYON_SEED == KEYON_SEED, "key-on include has another seed");
      check(TB_KEYON_MASK == u_cut.unknown_chains(),
            $sformatf("key-on mask %h, the CUT table's unknown chains %h", TB_KEYON_MASK,
                      u_cut.unknown_chains()));
      check(TB_KEYON_MASK != 0, "no unknown chains in the CUT table");
      profile = make_profile(KEYON_PATTERNS, KEYON_SHIFT_DIV, KEYON_SE_SETTLE,
                             KEYON_CAPTURE_PULSES);
      profile.seed = KEYON_SEED;

      reset_dut(4, 1'b1);
      r = reset_release;
      length = model_run_cycles(profile) + 1;
      wait_done(length + 200);
      check(longint'(cycle) - r == length,
            $sformatf("key-on run took %0d cycles from reset release, %0d expected", cycle - r,
                      length));
      ms = real'(cycle - r) / 333.0e3;
      $display("KEYON RUN CYCLES %0d %.3f", cycle - r, ms);
      check(ms <= 3.5, $sformatf("key-on run takes %.3f ms at 333 MHz", ms));

      check_outcome("key-on", CAUSE_PASS, signature, 1'b1);
      read_reg(REG_PROGRESS, progress);
      check(progress == KEYON_PATTERNS, $sformatf("key-on: PROGRESS %0d", progress));
      check(u_mon.run_keyon, "monitor did not see a key-on run");
      check_complete_run("key-on", profile, r + 1);
    endtask

    // PROFILES
    task test_profile_div(input int unsigned shift_div);
      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run($sformatf("D %0d", shift_div), make_profile(20, shift_div, 2, 2));
      passing_run($sformatf("D %0d, S 3, one pulse", shift_div),
                  make_profile(9, shift_div, 3, 1));
    endtask

    task test_settle(input int unsigned se_settle);
      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run($sformatf("S %0d", se_settle), make_profile(16, 2, se_settle, 2));
      passing_run($sformatf("S %0d, D 1, one pulse", se_settle), make_profile(11, 1, se_settle, 1));
    endtask

    task test_capture(input int unsigned pulses);
      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run($sformatf("C %0d", pulses), make_profile(24, 2, 2, pulses));
      passing_run($sformatf("C %0d, D 4, S 5", pulses), make_profile(7, 4, 5, pulses));
    endtask

    // One pattern, with STATUS read at the edges of BUSY and DONE
    task test_patterns_1();
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] status;
      longint      x;
      longint      d;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run("P 1", make_profile(1, 2, 2, 2));

      // d - 2 and d, then d - 1 in a second run
      for (int pass = 0; pass < 2; pass++) begin
        profile = make_profile(1, 1, 3, pass + 1);
        signature = model_signature(profile);
        start_run(profile, signature, x);
        d = x + 2 + model_run_cycles(profile);
        if (pass == 0) begin
          status_at(d - 2, status);
          check(status_busy(status) && !status_done(status) &&
                status_phase(status) == PHASE_EXIT_RESET,
                $sformatf("STATUS %08h in cycle d - 2", status));
          status_at(d, status);
          check(!status_busy(status) && status_done(status) && status_result(status) == RESULT_PASS
                && status_cause(status) == CAUSE_PASS,
                $sformatf("STATUS %08h in cycle d", status));
          check(lbist_done === 1'b1, "lbist_done low after cycle d");
        end else begin
          status_at(d - 1, status);
          check(status_busy(status) && !status_done(status) &&
                status_result(status) == RESULT_FAIL && status_cause(status) == CAUSE_RUNNING &&
                status_phase(status) == PHASE_EXIT_RESET,
                $sformatf("STATUS %08h in cycle d - 1", status));
          wait_done(100);
          check(longint'(cycle) == d, $sformatf("lbist_done in cycle %0d, %0d expected", cycle, d));
        end
        check_outcome($sformatf("P 1, C %0d", pass + 1), CAUSE_PASS, signature);
        check_complete_run($sformatf("P 1, C %0d", pass + 1), profile, x + 2);
      end
    endtask

    task test_patterns_2();
      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run("P 2", make_profile(2, 2, 2, 2));
      passing_run("P 2, D 8, S 1, one pulse", make_profile(2, 8, 1, 1));
    endtask

    task test_short_run();
      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run("P 37", make_profile(37, 2, 2, 2));
    endtask

    // The largest pattern count
    task test_long_run();
      reset_dut(3, 1'b0);
      wait_cycles(30);
      passing_run("P 65535", make_profile(65535, 1, 1, 1));
    endtask

    // FAULTS
    // Short runs keep every fault run cheap
    function profile_t fault_profile(input int unsigned pulses);
      return make_profile(12, 1, 2, pulses);
    endfunction

    function int random_node();
      return int'(random_below(u_cut.flops + u_cut.gates));
    endfunction

    task test_fault_stuck();
      profile_t    profile;
      logic [31:0] good;
      logic [31:0] faulty;
      int          node_index;
      int          kind;
      bit          found;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      profile = fault_profile(2);
      good = model_signature(profile);

      // One fault on a gate and one on a flop output
      for (int target = 0; target < 2; target++) begin
        found = 1'b0;
        for (int attempt = 0; attempt < 200 && !found; attempt++) begin
          node_index = target == 0 ? u_cut.flops + int'(random_below(u_cut.gates)) :
                                     int'(random_below(u_cut.flops));
          kind = attempt % 2 == 0 ? FAULT_SA0 : FAULT_SA1;
          lbist_ref_set_fault(kind, node_index);
          faulty = model_signature(profile);
          found = faulty != good && lbist_ref_run_unknown() == 0;
        end
        lbist_ref_set_fault(FAULT_NONE, 0);
        check(found, "no stuck-at fault that changes the signature");
        if (!found) return;
        $display("cycle %0d: stuck-at-%0d on node %0d, signature %08h, fault-free %08h", cycle,
                 kind - 1, node_index, faulty, good);
        fault_both(kind, node_index);
        software_run($sformatf("stuck-at on node %0d", node_index), profile, good, CAUSE_MISMATCH,
                     faulty);
        fault_both(FAULT_NONE, 0);
      end
      passing_run("fault-free after the faults", profile);
    endtask

    task test_fault_transition();
      profile_t    single;
      profile_t    pair;
      logic [31:0] good_single;
      logic [31:0] good_pair;
      logic [31:0] faulty_single;
      logic [31:0] faulty_pair;
      int          node_index;
      int          kind;
      int          candidates;
      bit          found;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      single = fault_profile(1);
      pair = fault_profile(2);
      pair.seed = single.seed;
      good_single = model_signature(single);
      good_pair = model_signature(pair);

      found = 1'b0;
      candidates = 0;
      for (int attempt = 0; attempt < 400 && !found; attempt++) begin
        node_index = u_cut.flops + int'(random_below(u_cut.gates));
        kind = attempt % 2 == 0 ? FAULT_STR : FAULT_STF;
        lbist_ref_set_fault(kind, node_index);
        faulty_single = model_signature(single);
        if (lbist_ref_run_unknown() != 0 || faulty_single != good_single) continue;
        faulty_pair = model_signature(pair);
        candidates++;
        found = faulty_pair != good_pair && lbist_ref_run_unknown() == 0;
      end
      lbist_ref_set_fault(FAULT_NONE, 0);
      check(found, "no transition fault that the pulse pair detects");
      if (!found) return;
      $display("cycle %0d: %s on node %0d after %0d candidates, signature %08h, fault-free %08h",
               cycle, kind == FAULT_STR ? "slow-to-rise" : "slow-to-fall", node_index, candidates,
               faulty_pair, good_pair);

      fault_both(kind, node_index);
      software_run("transition fault, one pulse", single, good_single, CAUSE_PASS, faulty_single);
      software_run("transition fault, pulse pair", pair, good_pair, CAUSE_MISMATCH, faulty_pair);
      check(u_cut.at_speed_edges >= pair.patterns,
            $sformatf("%0d at-speed capture edges in the CUT", u_cut.at_speed_edges));
      fault_both(FAULT_NONE, 0);
    endtask

    task test_fault_random();
      profile_t    profile;
      logic [31:0] good;
      logic [31:0] faulty;
      int          node_index;
      int          kind;
      int          detected;
      int          runs;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      detected = 0;
      runs = 0;
      for (int index = 0; index < 20; index++) begin
        profile = make_profile(4 + random_below(6), 1, 1 + random_below(3), 1 + random_below(2));
        kind = FAULT_SA0 + index % 4;
        lbist_ref_set_fault(FAULT_NONE, 0);
        good = model_signature(profile);
        node_index = random_node();
        lbist_ref_set_fault(kind, node_index);
        faulty = model_signature(profile);
        if (lbist_ref_run_unknown() != 0) begin
          $display("cycle %0d: fault %0d on node %0d makes the signature unknown, skipped", cycle,
                   kind, node_index);
          continue;
        end
        if (faulty != good) detected++;
        $display("cycle %0d: fault %0d on node %0d, %s, signature %08h%s", cycle, kind, node_index,
                 profile_text(profile), faulty, faulty != good ? ", detected" : "");
        u_cut.set_fault(kind, node_index);
        software_run($sformatf("random fault %0d", index), profile, faulty, CAUSE_PASS, faulty);
        runs++;
      end
      fault_both(FAULT_NONE, 0);
      check(runs >= 16, $sformatf("only %0d of 20 fault runs had a known signature", runs));
      check(detected > 0, "no random fault changed the signature");
    endtask

    // UNKNOWN FLOPS
    // Unmasked, the unknown values reach the MISR. The four-state simulator shows them as X in
    // the signature. Under Verilator they are random bits, so two runs of one profile must
    // end with different signatures.
    task test_unknown_masked();
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] value;
      logic [31:0] first;
      longint      x;
      bit          err;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      check(u_cut.unknowns > 0, "the CUT table has no unknown flops");
      check((u_cut.unknown_chains() & ~TB_KEYON_MASK) == 0, "reset mask misses an unknown chain");
      profile = make_profile(12, 1, 2, 2);
      passing_run("unknown chains masked", profile);

      set_chain_mask('0);
      signature = model_signature(profile);
      check(lbist_ref_run_unknown() == 1, "model finds the unmasked signature known");
      for (int pass = 0; pass < 2; pass++) begin
        start_run(profile, signature, x);
        wait_until(x + 2);
        wait_done(model_run_cycles(profile) + 200);
        check(longint'(cycle) == x + 2 + model_run_cycles(profile), "unmasked run length");
        apb_read(REG_SIGNATURE, value, err);
        check(!err, "SIGNATURE read refused");
  `ifdef VERILATOR
        check(lbist_result === RESULT_PASS || lbist_result === RESULT_FAIL,
              $sformatf("lbist_result %b", lbist_result));
        if (pass == 0) first = value;
        else
          check(value != first,
                $sformatf("unmasked signature %08h twice, so no unknown reached it", value));
  `else
        check($isunknown(value), $sformatf("unmasked signature %h has no unknown bit", value));
        check(lbist_result !== RESULT_PASS, "unmasked run with an unknown signature passed");
  `endif
        $display("cycle %0d: unmasked signature %h, result %b", cycle, value, lbist_result);
        check(u_mon.loads == profile.patterns + 1 && u_mon.windows == profile.patterns,
              "unmasked run incomplete");
      end

      set_chain_mask(u_cut.unknown_chains());
      passing_run("masked again", make_profile(12, 1, 2, 2));
    endtask

    // ABORT
    typedef enum int {
      AT_INIT,
      AT_LOAD,
      AT_SETTLE,
      AT_CAPTURE,
      AT_COMPARE,
      AT_EXIT
    } when_e;

    // Cycle of the event and of a STATUS read ahead of it, in the given phase of a run
    function void phase_cycles(input when_e at, input profile_t profile,
                               input longint a, output longint event_cycle,
                               output longint read_cycle, output int unsigned phase);
      longint shift_cycles;
      longint e0;
      shift_cycles = CHAIN_LEN * profile.shift_div;
      e0 = run_exit(profile, a);
      case (at)
        AT_INIT: begin
          read_cycle = a;
          event_cycle = a + 2;
          phase = PHASE_INIT;
        end
        AT_LOAD: begin
          read_cycle = load_start(profile, a, 2) + 10;
          event_cycle = load_start(profile, a, 2) + shift_cycles / 2;
          phase = PHASE_LOAD;
        end
        AT_SETTLE: begin
          read_cycle = load_start(profile, a, 2) + shift_cycles + 1;
          event_cycle = load_start(profile, a, 2) + shift_cycles + 4;
          phase = PHASE_SETTLE;
        end
        AT_CAPTURE: begin
          read_cycle = load_start(profile, a, 1) + shift_cycles + profile.se_settle;
          event_cycle = load_start(profile, a, 2) + shift_cycles + profile.se_settle;
          phase = PHASE_CAPTURE;
        end
        AT_COMPARE: begin
          read_cycle = e0 + 1;
          event_cycle = e0 + 4;
          phase = PHASE_EXIT_SETTLE;
        end
        default: begin
          read_cycle = e0 + profile.se_settle + 2;
          event_cycle = e0 + profile.se_settle + 8;
          phase = PHASE_EXIT_RESET;
        end
      endcase
    endfunction

    function string when_name(input when_e at);
      case (at)
        AT_INIT: return "init";
        AT_LOAD: return "load";
        AT_SETTLE: return "settle";
        AT_CAPTURE: return "capture";
        AT_COMPARE: return "compare";
        default: return "exit";
      endcase
    endfunction

    function profile_t phase_profile();
      return make_profile(5, 2, 8, 2);
    endfunction

    // ABORT with the key in one phase. Before the exit sequence it starts the sequence two
    // cycles after the access, within it only the outcome changes.
    task abort_run(input when_e at, input int offset = 0);
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] progress;
      longint      x;
      longint      a;
      longint      e0;
      longint      d;
      longint      event_cycle;
      longint      read_cycle;
      int unsigned phase;
      logic [31:0] status;
      bit          err;
      string       label;

      label = $sformatf("abort in %s", when_name(at));
      profile = phase_profile();
      signature = model_signature(profile);
      start_run(profile, signature, x);
      a = x + 2;
      phase_cycles(at, profile, a, event_cycle, read_cycle, phase);
      event_cycle += offset;
      phase_at(label, read_cycle, phase);
      abort_at(event_cycle, err);
      check(!err, $sformatf("%s: ABORT refused", label));

      if (at == AT_COMPARE || at == AT_EXIT) e0 = run_exit(profile, a);
      else e0 = event_cycle + 2;
      d = e0 + profile.se_settle + CUT_RST_CYCLES + 1;
      status_at(d - 1, status);
      check(status_busy(status) && !status_done(status) && status_result(status) == RESULT_FAIL &&
            status_cause(status) == CAUSE_RUNNING && status_phase(status) == PHASE_EXIT_RESET,
            $sformatf("%s: STATUS %08h in cycle d - 1", label, status));
      wait_done(d - longint'(cycle) + 200);
      check(longint'(cycle) == d, $sformatf("%s: lbist_done in cycle %0d, %0d expected", label,
                                            cycle, d));
      check_outcome(label, CAUSE_ABORT, signature, 1'b0, at == AT_COMPARE || at == AT_EXIT);
      check(u_mon.exit_start == e0, $sformatf("%s: exit sequence from cycle %0d, %0d expected",
                                              label, u_mon.exit_start, e0));
      check(u_mon.exit_end == d, $sformatf("%s: cut_rst_n rose in %0d", label, u_mon.exit_end));
      check(u_mon.exit_reset_edges == CUT_RST_CYCLES + 1,
            $sformatf("%s: %0d CUT reset edges", label, u_mon.exit_reset_edges));
      if (at == AT_COMPARE || at == AT_EXIT) begin
        check(!u_mon.run_aborted, $sformatf("%s: the exit sequence changed", label));
        check_complete_run(label, profile, a);
      end else begin
        check(u_mon.run_aborted, $sformatf("%s: monitor missed the abort", label));
        check(u_mon.loads < profile.patterns + 1, $sformatf("%s: run completed", label));
        if (at != AT_CAPTURE) begin
          read_reg(REG_PROGRESS, progress);
          check(progress == u_mon.windows, $sformatf("%s: PROGRESS %0d, %0d windows", label,
                                                     progress, u_mon.windows));
        end
      end
      if (at == AT_INIT) check(u_mon.shifts == 0, $sformatf("%s: %0d shift edges", label,
                                                           u_mon.shifts));
    endtask

    task test_abort(input when_e at);
      reset_dut(3, 1'b0);
      wait_cycles(30);
      abort_run(at);
      if (at == AT_EXIT) begin
        // An ABORT in cycle d - 2 is taken, one in d - 1 meets the outcome and is refused
        abort_last_cycles();
      end
      passing_run("run after the abort", make_profile(3, 1, 2, 2));
    endtask

    task abort_last_cycles();
      profile_t    profile;
      logic [31:0] signature;
      longint      x;
      longint      d;
      bit          err;

      for (int late = 0; late < 2; late++) begin
        profile = phase_profile();
        signature = model_signature(profile);
        start_run(profile, signature, x);
        d = x + 2 + model_run_cycles(profile);
        abort_at(d - 2 + late, err);
        check(err == late, $sformatf("ABORT in cycle d - %0d %s", 2 - late,
                                     err ? "refused" : "taken"));
        wait_done(100);
        check(longint'(cycle) == d, $sformatf("lbist_done in cycle %0d, %0d expected", cycle, d));
        check_outcome($sformatf("abort in cycle d - %0d", 2 - late),
                      late ? CAUSE_PASS : CAUSE_ABORT, signature);
        check_complete_run("late abort", profile, x + 2);
      end
    endtask

    // BLOCK RESET
    // After the reset the exit sequence runs with the reset value of SE_SETTLE, and ABORT
    // is refused because no run is under way.
    task check_reset_exit(input string label, input longint r);
      longint      e0;
      longint      rise;
      logic [31:0] status;
      logic [31:0] value;
      bit          err;

      e0 = r + 1;
      rise = e0 + KEYON_SE_SETTLE + CUT_RST_CYCLES + 1;
      check(reset_release == r, $sformatf("%s: reset released in %0d", label, reset_release));
      status_at(r + 1, status);
      check(u_mon.reset_release == r,
            $sformatf("%s: monitor saw reset release in %0d", label, u_mon.reset_release));
      check(status_busy(status) && !status_done(status) && status_result(status) == RESULT_FAIL &&
            status_cause(status) == CAUSE_NONE && status_phase(status) == PHASE_EXIT_SETTLE,
            $sformatf("%s: STATUS %08h in cycle r + 1", label, status));
      abort_at(r + 4, err);
      check(err, $sformatf("%s: ABORT taken in the exit sequence of a reset", label));
      status_at(rise - 1, status);
      check(status_busy(status) && !status_done(status) && status_cause(status) == CAUSE_NONE &&
            status_phase(status) == PHASE_EXIT_RESET,
            $sformatf("%s: STATUS %08h in the cycle before cut_rst_n rises", label, status));
      wait_until(rise + 2);
      check(u_mon.exit_after_reset && u_mon.exit_start == e0 && u_mon.exit_end == rise,
            $sformatf("%s: reset exit sequence from %0d to %0d, %0d to %0d expected", label,
                      u_mon.exit_start, u_mon.exit_end, e0, rise));
      check(u_mon.exit_reset_edges == CUT_RST_CYCLES + 1,
            $sformatf("%s: %0d CUT reset edges", label, u_mon.exit_reset_edges));
      check(lbist_done === 1'b0 && lbist_result === RESULT_FAIL,
            $sformatf("%s: lbist_done %b, lbist_result %b after the reset", label, lbist_done,
                      lbist_result));
      expect_status(label, 1'b0, 1'b0, RESULT_FAIL, CAUSE_NONE, PHASE_IDLE);
      read_reg(REG_SIGNATURE, value);
      check(value == 0, $sformatf("%s: SIGNATURE %08h after the reset", label, value));
      read_reg(REG_PROGRESS, value);
      check(value == 0, $sformatf("%s: PROGRESS %08h after the reset", label, value));
      check(!status_keyon(status), $sformatf("%s: STATUS.KEYON after the reset", label));
    endtask

    task reset_in_run(input when_e at, input int cycles);
      profile_t    profile;
      logic [31:0] signature;
      longint      x;
      longint      event_cycle;
      longint      read_cycle;
      int unsigned phase;
      string       label;

      label = $sformatf("%0d-cycle reset in %s", cycles, when_name(at));
      profile = phase_profile();
      signature = model_signature(profile);
      start_run(profile, signature, x);
      phase_cycles(at, profile, x + 2, event_cycle, read_cycle, phase);
      phase_at(label, read_cycle, phase);
      wait_until(event_cycle);
      reset_dut(cycles, 1'b0);
      check_reset_exit(label, event_cycle + cycles);
      check(u_mon.runs > 0 && (at == AT_COMPARE || at == AT_EXIT || u_mon.run_interrupted),
            $sformatf("%s: monitor did not see the run cut", label));
    endtask

    task test_reset(input when_e at);
      reset_dut(3, 1'b0);
      wait_cycles(30);
      reset_in_run(at, 3);
      passing_run("run after the reset", make_profile(3, 1, 2, 2));
    endtask

    task test_reset_one_cycle_load();
      reset_dut(3, 1'b0);
      wait_cycles(30);
      reset_in_run(AT_LOAD, 1);
      passing_run("run after the reset", make_profile(3, 1, 2, 2));
    endtask

    // A one-cycle reset with keyon_en high starts a key-on run, which is then aborted in its
    // third load
    task test_reset_one_cycle_keyon();
      profile_t    profile;
      profile_t    keyon;
      logic [31:0] signature;
      logic [31:0] status;
      longint      x;
      longint      r;
      longint      event_cycle;
      bit          err;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      profile = phase_profile();
      signature = model_signature(profile);
      start_run(profile, signature, x);
      wait_until(load_start(profile, x + 2, 1) + 40);
      reset_dut(1, 1'b1);
      r = reset_release;
      keyon_en = 1'b0;

      keyon = make_profile(KEYON_PATTERNS, KEYON_SHIFT_DIV, KEYON_SE_SETTLE, KEYON_CAPTURE_PULSES);
      keyon.seed = KEYON_SEED;
      status_at(r + 1, status);
      check(status_busy(status) && status_keyon(status) && status_phase(status) == PHASE_INIT &&
            status_cause(status) == CAUSE_RUNNING,
            $sformatf("STATUS %08h in the first cycle of a key-on run", status));
      event_cycle = load_start(keyon, r + 1, 2) + 17;
      abort_at(event_cycle, err);
      check(!err, "ABORT of the key-on run refused");
      wait_done(event_cycle + 2 + KEYON_SE_SETTLE + CUT_RST_CYCLES + 1 - longint'(cycle) + 100);
      check(longint'(cycle) == event_cycle + 2 + KEYON_SE_SETTLE + CUT_RST_CYCLES + 1,
            $sformatf("aborted key-on run ended in cycle %0d", cycle));
      check(u_mon.run_keyon && u_mon.run_start == r + 1 && u_mon.run_aborted,
            $sformatf("monitor: key-on %0d, start %0d, aborted %0d", u_mon.run_keyon,
                      u_mon.run_start, u_mon.run_aborted));
      check_outcome("aborted key-on run", CAUSE_ABORT, '0, 1'b1, 1'b0);
      passing_run("software run after key-on", make_profile(3, 1, 2, 2));

      // A reset in the load of a key-on run leaves STATUS.KEYON 0
      reset_dut(3, 1'b1);
      r = reset_release;
      keyon_en = 1'b0;
      status_at(r + 1, status);
      check(status_busy(status) && status_keyon(status) && status_cause(status) == CAUSE_RUNNING,
            $sformatf("STATUS %08h in the first cycle of the second key-on run", status));
      wait_until(load_start(keyon, r + 1, 0) + 30);
      reset_dut(3, 1'b0);
      check_reset_exit("reset in a key-on run", reset_release);
      check(u_mon.run_keyon && u_mon.run_interrupted, "monitor did not see the key-on run cut");
    endtask

    // COMPARATORS
    // One comparator copy of the signature is forced to its complement, so the two copies
    // disagree whatever the MISR holds.
    task test_disagree();
      profile_t    profile;
      logic [31:0] signature;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      for (int copy = 0; copy < 2; copy++) begin
        profile = make_profile(4, 1, 2, 2);
        signature = model_signature(profile);

        // Copy A holds the signature, copy B its complement. Either is made to differ from
        // its EXPECT copy in one bit while the other still matches.
        force_comparator(copy, copy == 0 ? signature ^ 32'h1 : ~signature ^ 32'h8000_0000);
        software_run($sformatf("comparator %s forced", copy == 0 ? "A" : "B"), profile,
                     signature, CAUSE_DISAGREE, signature);
        force_comparator(2, '0);
      end
      passing_run("comparators released", make_profile(4, 1, 2, 2));
    endtask

    // The interrupt follows IRQ_STATUS.DONE by one cycle, so it rises in cycle d + 1
    task test_wrong_expect();
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] wrong;
      logic [31:0] value;
      longint      x;
      longint      d;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      write_reg(REG_IRQ_ENABLE, 32'h1);
      profile = make_profile(10, 2, 2, 2);
      signature = model_signature(profile);
      wrong = signature ^ (32'h1 << random_below(MISR_W));
      start_run(profile, wrong, x);
      d = x + 2 + model_run_cycles(profile);
      wait_until(x + 2);
      wait_done(model_run_cycles(profile) + 200);
      check(longint'(cycle) == d, $sformatf("lbist_done in cycle %0d, %0d expected", cycle, d));
      check(irq === 1'b0, "irq high in cycle d");
      wait_cycles(1);
      check(irq === 1'b1, "irq low in cycle d + 1 with IRQ_ENABLE.DONE set");
      check_outcome("EXPECT off by one bit", CAUSE_MISMATCH, signature);
      check_complete_run("EXPECT off by one bit", profile, x + 2);
      read_reg(REG_IRQ_STATUS, value);
      check(value[0], $sformatf("IRQ_STATUS %08h after the run", value));
      write_reg(REG_IRQ_STATUS, 32'h1);
      wait_cycles(2);
      check(irq === 1'b0, "irq high after IRQ_STATUS.DONE was cleared");
      passing_run("EXPECT right", profile);
    endtask

    task test_back_to_back_seeds();
      profile_t first;
      profile_t second;
      reset_dut(3, 1'b0);
      wait_cycles(30);
      first = make_profile(8, 1, 2, 2);
      second = first;
      do second.seed = random_seed(); while (second.seed == first.seed);
      check(model_signature(first) != model_signature(second),
            "two seeds give one signature in the model");
      passing_run("first seed", first);
      passing_run("second seed", second);
      passing_run("first seed again", first);
    endtask

    // DEAD CUT
    // With the scan-out held at 0 the MISR steps from all ones on zero lines alone, so a zero
    // EXPECT fails and the signature is the model's for an all-zero response, whatever the
    // mask. The second run leaves the unknown chains open, which the clamp hides.
    task test_dead_cut();
      profile_t    profile;
      logic [31:0] dead;
      logic [31:0] live;
      string       label;

      reset_dut(3, 1'b0);
      wait_cycles(30);
      u_cut.clamp_scan_out(1'b1);
      for (int pass = 0; pass < 2; pass++) begin
        profile = pass == 0 ? make_profile(6, 2, 2, 2) : make_profile(3, 1, 1, 1);
        label = pass == 0 ? "dead scan-out" : "dead scan-out, no chain masked";
        if (pass == 1) set_chain_mask('0);
        else begin
          live = model_signature(profile);
          check(lbist_ref_run_unknown() == 0, $sformatf("%s: model signature unknown", label));
        end
        dead = lbist_ref_run_zero(profile.patterns);
        check(lbist_ref_run_unknown() == 0 && dead != 0,
              $sformatf("%s: all-zero response gives %08h in the model", label, dead));
        if (pass == 0)
          check(dead != live, $sformatf("%s: live and dead CUT give one signature", label));
        $display("cycle %0d: %s, %s, signature %08h", cycle, label, profile_text(profile), dead);
        software_run(label, profile, 32'h0, CAUSE_MISMATCH, dead);
      end

      u_cut.clamp_scan_out(1'b0);
      set_chain_mask(TB_KEYON_MASK);
      passing_run("scan-out released", make_profile(6, 2, 2, 2));
    endtask

  endclass

  // SHARED HELPERS
  // Module-level entry points to the helpers of the class, for every test of the bench
  lbist_tests tests_a = new();

  function automatic int unsigned next_random();
    return tests_a.next_random();
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return tests_a.random_below(limit);
  endfunction

  function automatic logic [31:0] random_seed();
    return tests_a.random_seed();
  endfunction

  function automatic profile_t make_profile(input int unsigned patterns,
                                            input int unsigned shift_div,
                                            input int unsigned se_settle,
                                            input int unsigned pulses);
    return tests_a.make_profile(patterns, shift_div, se_settle, pulses);
  endfunction

  function automatic string profile_text(input profile_t profile);
    return tests_a.profile_text(profile);
  endfunction

  function automatic logic [31:0] model_signature(input profile_t profile);
    return tests_a.model_signature(profile);
  endfunction

  function automatic longint model_run_cycles(input profile_t profile);
    return tests_a.model_run_cycles(profile);
  endfunction

  function automatic longint load_start(input profile_t profile, input longint a,
                                        input int unsigned load);
    return tests_a.load_start(profile, a, load);
  endfunction

  function automatic longint run_exit(input profile_t profile, input longint a);
    return tests_a.run_exit(profile, a);
  endfunction

  task automatic status_at(input longint at, output logic [31:0] status);
    tests_a.status_at(at, status);
  endtask

  task automatic abort_at(input longint at, output bit err);
    tests_a.abort_at(at, err);
  endtask

  task automatic expect_status(input string label, input bit busy, input bit done,
                               input logic [1:0] result, input int unsigned cause,
                               input int phase = -1);
    tests_a.expect_status(label, busy, done, result, cause, phase);
  endtask

  task automatic check_outcome(input string label, input int unsigned cause,
                               input logic [31:0] signature, input bit keyon = 1'b0,
                               input bit whole_run = 1'b1);
    tests_a.check_outcome(label, cause, signature, keyon, whole_run);
  endtask

  function automatic void check_complete_run(input string label, input profile_t profile,
                                             input longint a);
    tests_a.check_complete_run(label, profile, a);
  endfunction

  task automatic software_run(input string label, input profile_t profile,
                              input logic [31:0] expect_value, input int unsigned cause,
                              input logic [31:0] signature);
    tests_a.software_run(label, profile, expect_value, cause, signature);
  endtask

  task automatic passing_run(input string label, input profile_t profile);
    tests_a.passing_run(label, profile);
  endtask

  task automatic test_keyon_default();
    tests_a.test_keyon_default();
  endtask

  // TEST SELECTION
  task automatic run_tests_a(input string name, output bit known);
    known = 1'b1;
    case (name)
      "test_keyon_default": begin
        // The list starts this test with every flop drawn at random
        check(start_state_known, "block or CUT outputs unknown before the first clock edge");
        tests_a.test_keyon_default();
      end
      "test_profile_div1": tests_a.test_profile_div(1);
      "test_profile_div2": tests_a.test_profile_div(2);
      "test_profile_div4": tests_a.test_profile_div(4);
      "test_profile_div8": tests_a.test_profile_div(8);
      "test_settle_1": tests_a.test_settle(1);
      "test_settle_15": tests_a.test_settle(15);
      "test_capture_1": tests_a.test_capture(1);
      "test_capture_2": tests_a.test_capture(2);
      "test_patterns_1": tests_a.test_patterns_1();
      "test_patterns_2": tests_a.test_patterns_2();
      "test_short_run": tests_a.test_short_run();
      "test_long_run": tests_a.test_long_run();
      "test_fault_stuck": tests_a.test_fault_stuck();
      "test_fault_transition": tests_a.test_fault_transition();
      "test_fault_random": tests_a.test_fault_random();
      "test_unknown_masked": tests_a.test_unknown_masked();
      "test_abort_init": tests_a.test_abort(lbist_tests::AT_INIT);
      "test_abort_load": tests_a.test_abort(lbist_tests::AT_LOAD);
      "test_abort_settle": tests_a.test_abort(lbist_tests::AT_SETTLE);
      "test_abort_capture": tests_a.test_abort(lbist_tests::AT_CAPTURE);
      "test_abort_compare": tests_a.test_abort(lbist_tests::AT_COMPARE);
      "test_abort_exit": tests_a.test_abort(lbist_tests::AT_EXIT);
      "test_reset_init": tests_a.test_reset(lbist_tests::AT_INIT);
      "test_reset_load": tests_a.test_reset(lbist_tests::AT_LOAD);
      "test_reset_settle": tests_a.test_reset(lbist_tests::AT_SETTLE);
      "test_reset_capture": tests_a.test_reset(lbist_tests::AT_CAPTURE);
      "test_reset_compare": tests_a.test_reset(lbist_tests::AT_COMPARE);
      "test_reset_exit": tests_a.test_reset(lbist_tests::AT_EXIT);
      "test_reset_one_cycle_load": tests_a.test_reset_one_cycle_load();
      "test_reset_one_cycle_keyon": tests_a.test_reset_one_cycle_keyon();
      "test_disagree": tests_a.test_disagree();
      "test_wrong_expect": tests_a.test_wrong_expect();
      "test_back_to_back_seeds": tests_a.test_back_to_back_seeds();
      "test_dead_cut": tests_a.test_dead_cut();
      default: known = 1'b0;
    endcase
  endtask

  // COMPARATOR FORCE
  // The comparator copies are those named in the design note. A forced copy holds from the
  // start of the run until after lbist_done, which covers the compare in cycle d - 1. The
  // force and release sit in processes of their own, because Verilator refuses a release
  // inside a task on a flop of the design.
  logic [MISR_W-1:0] forced_copy;
  logic              force_copy_a = 1'b0;
  logic              force_copy_b = 1'b0;

  always @(posedge force_copy_a) force u_dut.u_misr.copy_a_signature_q = forced_copy;
  always @(negedge force_copy_a) release u_dut.u_misr.copy_a_signature_q;
  always @(posedge force_copy_b) force u_dut.u_misr.copy_b_signature_n_q = forced_copy;
  always @(negedge force_copy_b) release u_dut.u_misr.copy_b_signature_n_q;

  task automatic force_comparator(input int copy, input logic [MISR_W-1:0] value);
    forced_copy = value;
    force_copy_a = copy == 0;
    force_copy_b = copy == 1;
    #0;
  endtask
