  // CUT EDGE LOG
  // A cycle's CUT edge is known half a cycle after it, as in the monitor, so the log holds
  // every edge up to two cycles before the current one.
  typedef struct {
    longint unsigned at;
    logic            se;
    logic            rst_n;
    logic            test_mode;
  } cut_edge_t;

  cut_edge_t       edge_log[$];
  bit              edge_log_on = 1'b0;
  longint unsigned edge_total = 0;
  longint unsigned edge_seen = 0;
  bit              edge_sampled = 1'b0;
  longint unsigned edge_cycle;
  logic            edge_se;
  logic            edge_rst_n;
  logic            edge_test_mode;

  always @(posedge cut_clk) edge_total++;

  always @(negedge clk) begin
    cut_edge_t entry;
    if (edge_sampled && edge_log_on && edge_total != edge_seen) begin
      entry.at = edge_cycle;
      entry.se = edge_se;
      entry.rst_n = edge_rst_n;
      entry.test_mode = edge_test_mode;
      edge_log.push_back(entry);
    end
    edge_seen = edge_total;
    edge_sampled = 1'b1;
    edge_cycle = cycle;
    edge_se = cut_se;
    edge_rst_n = cut_rst_n;
    edge_test_mode = cut_test_mode;
  end

  function automatic void edge_log_start();
    edge_log.delete();
    edge_log_on = 1'b1;
  endfunction

  // ATE PIN FOLLOWING
  // Once the exit sequence after reset is over, cut_se in cycle n is ate_se of cycle n - 2
  // and cut_rst_n and cut_test_mode stay high.
  bit              follow_on = 1'b0;
  logic            follow_se_1;
  logic            follow_se_2;
  int unsigned     follow_cycles = 0;
  int unsigned     follow_errors = 0;

  always @(negedge clk) begin
    if (follow_on) begin
      follow_cycles++;
      if (cut_se !== follow_se_2 || cut_rst_n !== 1'b1 || cut_test_mode !== 1'b1) begin
        follow_errors++;
        if (follow_errors <= 10)
          $error("cycle %0d: cut_se %b, ate_se two cycles before %b, cut_rst_n %b, %s %b", cycle,
                 cut_se, follow_se_2, cut_rst_n, "cut_test_mode", cut_test_mode);
      end
    end
    follow_se_2 = follow_se_1;
    follow_se_1 = ate_se;
  end

  // MISSION WATCH
  // In mission state outside a run the CUT outputs and the result stay as they are
  bit              watch_on = 1'b0;
  logic            watch_done;
  logic [1:0]      watch_result;
  int unsigned     watch_cycles = 0;
  int unsigned     watch_errors = 0;

  always @(negedge clk) begin
    if (watch_on) begin
      watch_cycles++;
      if (cut_se !== 1'b0 || cut_test_mode !== 1'b0 || cut_rst_n !== 1'b1 || ate_so !== '0 ||
          lbist_done !== watch_done || lbist_result !== watch_result) begin
        watch_errors++;
        if (watch_errors <= 10)
          $error("cycle %0d: mission outputs changed: %s %b %b %b, ate_so %b, %s %b %b", cycle,
                 "cut_se, cut_test_mode, cut_rst_n", cut_se, cut_test_mode, cut_rst_n, ate_so,
                 "lbist_done, lbist_result", lbist_done, lbist_result);
      end
    end
  end

  function automatic void watch_start();
    watch_done = lbist_done;
    watch_result = lbist_result;
    watch_cycles = 0;
    watch_errors = 0;
    watch_on = 1'b1;
  endfunction

  // PREADY TRACE
  bit              pready_on = 1'b0;
  logic            pready_trace[longint unsigned];

  always @(negedge clk) if (pready_on) pready_trace[cycle] = apb_pready;

  // APB OUTPUTS OUTSIDE AN ACCESS
  // PSLVERR only in an access phase, read data only in the access phase of a read
  bit              apb_idle_on = 1'b0;
  int unsigned     apb_idle_cycles = 0;
  int unsigned     apb_idle_errors = 0;

  always @(negedge clk) begin
    if (apb_idle_on) begin
      apb_idle_cycles++;
      if ((!(apb_psel && apb_penable) && apb_pslverr !== 1'b0) ||
          (!(apb_psel && apb_penable && !apb_pwrite) && apb_prdata !== '0)) begin
        apb_idle_errors++;
        if (apb_idle_errors <= 10)
          $error("cycle %0d: apb_pslverr %b, apb_prdata %h with psel %b, penable %b, pwrite %b",
                 cycle, apb_pslverr, apb_prdata, apb_psel, apb_penable, apb_pwrite);
      end
    end
  end

  function automatic void check_apb_idle();
    apb_idle_on = 1'b0;
    check(apb_idle_errors == 0 && apb_idle_cycles > 100,
          $sformatf("APB outputs off outside an access in %0d of %0d cycles", apb_idle_errors,
                    apb_idle_cycles));
  endfunction

  // TESTS
  class lbist_tests_b;

    // CONSTANTS
    localparam int ATTEMPTS = 40;
    localparam int STAGES = (CHAINS / CHANNELS) * (CHAIN_LEN + 1) - 1;
    localparam logic [31:0] ALARM_BIT = 32'h400;
    localparam logic [31:0] IRQ_ALARM = 32'h2;
    localparam logic [11:0] UNMAPPED[10] = '{12'h00C, 12'h038, 12'h03C, 12'h040, 12'h0FC,
                                           12'h100 + 12'(4 * MASK_WORDS), 12'h1FC, 12'h800,
                                           12'hFFC, 12'h104 + 12'(4 * MASK_WORDS)};

    // EDGE CHECKS
    // Compares the logged edges up to two cycles back with the edges the tester asked for
    task check_tester_edges(input string label);
      cut_edge_t       seen;
      longint unsigned horizon;
      int              errors;
      horizon = cycle - 2;
      errors = 0;
      while (edge_log.size() > 0 || (u_tester.edges_expected.size() > 0 &&
                                     u_tester.edges_expected[0].at <= horizon)) begin
        if (edge_log.size() == 0) begin
          errors++;
          if (errors <= 5)
            $error("cycle %0d: %s: no CUT edge in cycle %0d", cycle, label,
                   u_tester.edges_expected[0].at);
          void'(u_tester.edges_expected.pop_front());
          continue;
        end
        seen = edge_log[0];
        if (u_tester.edges_expected.size() == 0 || u_tester.edges_expected[0].at > seen.at) begin
          errors++;
          if (errors <= 5)
            $error("cycle %0d: %s: CUT edge in cycle %0d that the tester did not ask for", cycle,
                   label, seen.at);
          void'(edge_log.pop_front());
          continue;
        end
        if (u_tester.edges_expected[0].at < seen.at) begin
          errors++;
          if (errors <= 5)
            $error("cycle %0d: %s: no CUT edge in cycle %0d", cycle, label,
                   u_tester.edges_expected[0].at);
          void'(u_tester.edges_expected.pop_front());
          continue;
        end
        if (seen.se !== u_tester.edges_expected[0].shift || seen.rst_n !== 1'b1 ||
            seen.test_mode !== 1'b1) begin
          errors++;
          if (errors <= 5)
            $error("cycle %0d: %s: CUT edge in cycle %0d with cut_se %b, cut_rst_n %b, %s %b",
                   cycle, label, seen.at, seen.se, seen.rst_n, "cut_test_mode", seen.test_mode);
        end
        void'(edge_log.pop_front());
        void'(u_tester.edges_expected.pop_front());
      end
      check(errors == 0, $sformatf("%s: %0d CUT edges off the tester's commands", label, errors));
    endtask

    // Edges of the exit sequence after a reset into an ATE state. The CUT gets an edge in
    // cycle r, none while cut_se settles, then the counted reset edges and one more, and
    // none after that.
    task check_ate_exit_edges(input string label, input longint r);
      longint      first;
      longint      last;
      int          errors;
      int          index;
      first = r + 1 + KEYON_SE_SETTLE;
      last = first + CUT_RST_CYCLES;
      errors = 0;
      index = 0;
      while (edge_log.size() > 0 && longint'(edge_log[0].at) < r) void'(edge_log.pop_front());
      check(edge_log.size() > 0 && longint'(edge_log[0].at) == r,
            $sformatf("%s: no CUT edge in cycle r", label));
      if (edge_log.size() > 0 && longint'(edge_log[0].at) == r) void'(edge_log.pop_front());
      for (longint at = first; at <= last; at++) begin
        if (edge_log.size() == 0 || longint'(edge_log[0].at) != at) begin
          errors++;
          if (errors <= 5) $error("%s: no CUT reset edge in cycle r + %0d", label, at - r);
          continue;
        end
        if (edge_log[0].rst_n !== 1'b0 || edge_log[0].se !== 1'b0 ||
            edge_log[0].test_mode !== 1'b1) begin
          errors++;
          if (errors <= 5)
            $error("%s: exit edge in cycle r + %0d with cut_rst_n %b, cut_se %b, cut_test_mode %b",
                   label, at - r, edge_log[0].rst_n, edge_log[0].se, edge_log[0].test_mode);
        end
        index++;
        void'(edge_log.pop_front());
      end
      check(errors == 0 && index == CUT_RST_CYCLES + 1,
            $sformatf("%s: %0d of %0d exit reset edges as specified", label, index,
                      CUT_RST_CYCLES + 1));
      check(edge_log.size() == 0,
            $sformatf("%s: %0d CUT edges after the exit sequence, first in cycle r + %0d", label,
                      edge_log.size(), edge_log.size() > 0 ? longint'(edge_log[0].at) - r : 0));
      edge_log.delete();
    endtask

    // Reset into an ATE state and its exit sequence. Returns in the first cycle in which the
    // tester may raise ate_se.
    task ate_reset(input string label, input bit bypass, output longint r);
      logic [31:0] status;
      longint      rise;

      u_tester.set_mode(1'b1, bypass);
      u_tester.edges_expected.delete();
      edge_log_start();
      follow_on = 1'b0;
      steps.reset_dut(4, 1'b0);
      r = reset_release;
      rise = r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 2;
      u_tester.so_start(bypass);

      tests_a.status_at(r + 1, status);
      check(status_busy(status) && status_phase(status) == PHASE_EXIT_SETTLE &&
            status_ate_mode(status) && status_ate_bypass(status) == bypass &&
            !status_pin_alarm(status) && status_cause(status) == CAUSE_NONE,
            $sformatf("%s: STATUS %08h in cycle r + 1", label, status));
      steps.wait_until(rise - 1);
      check(cut_rst_n === 1'b0 && cut_test_mode === 1'b1,
            $sformatf("%s: cut_rst_n %b, cut_test_mode %b in the cycle before the rise", label,
                      cut_rst_n, cut_test_mode));

      // STATUS read in the cycle of the rise
      fork
        steps.read_status(status);
        begin
          steps.wait_cycles(1);
          check(cut_rst_n === 1'b1 && cut_test_mode === 1'b1 && cut_se === 1'b0,
                $sformatf("%s: cut_rst_n %b, cut_test_mode %b, cut_se %b in cycle r + %0d", label,
                          cut_rst_n, cut_test_mode, cut_se, rise - r));
          follow_on = 1'b1;
        end
      join
      check(last_access == rise, $sformatf("%s: STATUS read in %0d, not in the rise", label,
                                           last_access));
      check(!status_busy(status) && !status_done(status) && status_phase(status) == PHASE_ATE &&
            status_result(status) == RESULT_FAIL && status_cause(status) == CAUSE_NONE &&
            status_ate_mode(status) && status_ate_bypass(status) == bypass &&
            !status_pin_alarm(status),
            $sformatf("%s: STATUS %08h after the exit sequence", label, status));
      check(lbist_done === 1'b0 && lbist_result === RESULT_FAIL,
            $sformatf("%s: lbist_done %b, lbist_result %b", label, lbist_done, lbist_result));
      steps.wait_cycles(3);
      check_ate_exit_edges(label, r);
    endtask

    // COMPRESSED STATE
    function logic [CHAINS-1:0] window_mask();
      logic [CHAINS-1:0] mask;
      for (int k = 0; k < CHAINS / CHANNELS; k++)
        mask[k*CHANNELS+:CHANNELS] = CHANNELS'(lbist_ref_ate_si(k));
      return mask;
    endfunction

    // Care bits of the latest pattern that the CUT does not hold
    function int care_misses();
      int misses;
      int flop;
      misses = 0;
      for (int i = 0; i < u_tester.care_count(); i++) begin
        flop = u_tester.care_flop(i);
        if (u_cut.ring[u_cut.slot(flop % CHAIN_LEN)][flop / CHAIN_LEN] !==
            1'(u_tester.care_value(i)))
          misses++;
      end
      return misses;
    endfunction

    // Random chains masked on top of the model's mask, away from the unknown chains. Their
    // unload would have reached pin (c mod MISR_W) mod CHANNELS, so the expected pins lose
    // those bits. The CUT must be settled after the latest capture.
    function int mask_extra_chains();
      logic [CHAINS-1:0] extra;
      int                mask_bits[];
      int                so_bits[];
      int                chain;
      extra = '0;
      repeat (1 + tests_a.random_below(8)) begin
        chain = int'(tests_a.random_below(CHAINS));
        if (!u_cut.unknown_chains()[chain]) extra[chain] = 1'b1;
      end
      mask_bits = new[CHAINS / CHANNELS];
      so_bits = new[CHAIN_LEN];
      for (int k = 0; k < CHAINS / CHANNELS; k++)
        mask_bits[k] = int'(extra[k*CHANNELS+:CHANNELS]);
      for (int s = 0; s < CHAIN_LEN; s++) begin
        so_bits[s] = 0;
        for (int c = 0; c < CHAINS; c++)
          if (extra[c] && u_cut.ring[u_cut.slot(CHAIN_LEN - 1 - s)][c] === 1'b1)
            so_bits[s] ^= 1 << ((c % MISR_W) % CHANNELS);
      end
      u_tester.mask_more(mask_bits, so_bits);
      return $countones(extra);
    endfunction

    function int care_bits_for(input int index);
      case (index % 8)
        2: return 560 + int'(tests_a.random_below(160));
        5: return 330 + int'(tests_a.random_below(100));
        7: return int'(tests_a.random_below(8));
        default: return 20 + int'(tests_a.random_below(280));
      endcase
    endfunction

    task test_ate_compressed();
      longint          r;
      longint unsigned w;
      int              length;
      int              shift_base;
      int              care;
      int              fall;
      int              capture_from;
      int              capture_to;
      int              edges;
      int              pulses;
      int              windows;
      int              unencodable;
      int              short_windows;
      int              held_captures;
      int              pairs;
      int              singles;
      int              encoded_high;
      int              extra_chains;
      int              misses;
      bit              mask_same;
      bit              cut_short;
      bit              after_short;
      logic [31:0]     status;
      logic [CHAINS-1:0] mask;

      u_tester.seed_random(tests_a.next_random());
      u_tester.set_geometry(CHAINS, CHAIN_LEN, PRPG_W);
      lbist_ref_ate_reset();
      ate_reset("compressed", 1'b0, r);

      length = lbist_ref_ate_window_cycles();
      shift_base = CHAINS / CHANNELS + PRPG_W / CHANNELS;
      check(length == shift_base + CHAIN_LEN,
            $sformatf("model window of %0d cycles, %0d expected", length, shift_base + CHAIN_LEN));

      windows = 0;
      unencodable = 0;
      short_windows = 0;
      held_captures = 0;
      pairs = 0;
      singles = 0;
      encoded_high = 0;
      extra_chains = 0;
      after_short = 1'b0;
      for (int index = 0; index <= ATTEMPTS; index++) begin
        // The last window unloads the response to the last capture
        care = index == ATTEMPTS ? 40 : care_bits_for(index);
        if (lbist_ref_ate_pattern(int'(tests_a.next_random()), care) == 0) begin
          unencodable++;
          $display("cycle %0d: pattern %0d with %0d care bits unencodable", cycle, index, care);
          if (index == ATTEMPTS) index--;
          continue;
        end
        if (care >= 300) encoded_high++;
        check(lbist_ref_ate_care_ok() == 1,
              $sformatf("pattern %0d: the model's channel bits miss a care bit", index));
        mask = window_mask();
        check((u_cut.unknown_chains() & ~mask) == 0,
              $sformatf("pattern %0d: mask %h leaves an unknown chain open", index, mask));

        // Window, cut short twice and otherwise held on for up to three cycles
        cut_short = !after_short && index != ATTEMPTS &&
                    ((index >= 11 && short_windows == 0) || (index >= 26 && short_windows == 1));
        if (!cut_short && !after_short && tests_a.random_below(2) == 0)
          extra_chains += mask_extra_chains();
        if (cut_short) fall = shift_base + 1 + int'(tests_a.random_below(CHAIN_LEN - 2));
        else fall = length + int'(tests_a.random_below(4));
        capture_from = fall;
        capture_to = fall;
        if (tests_a.random_below(2) == 0) begin
          capture_from = int'(tests_a.random_below(fall));
          capture_to = capture_from + 1 + int'(tests_a.random_below(12));
          if (capture_to > fall) capture_to = fall;
          held_captures++;
        end
        u_tester.compressed_window(fall, capture_from, capture_to, w, edges, mask_same);
        windows++;
        check(edges == (cut_short ? fall - shift_base : CHAIN_LEN),
              $sformatf("pattern %0d: %0d shift edges", index, edges));
        if (after_short)
          check(mask_same, $sformatf("pattern %0d: mask differs from the short window's", index));
        if (cut_short) begin
          short_windows++;
          $display("cycle %0d: window of pattern %0d cut short after %0d shift edges", cycle, index,
                   edges);
          u_tester.idle(1 + int'(tests_a.random_below(3)));
          after_short = 1'b1;
          continue;
        end
        after_short = 1'b0;

        // Care bits in the CUT, then one or two capture groups
        u_tester.idle(2 + int'(tests_a.random_below(3)));
        misses = care_misses();
        check(misses == 0, $sformatf("pattern %0d: %0d of %0d care bits not loaded", index, misses,
                                     u_tester.care_count()));
        if (index == ATTEMPTS) break;
        pulses = 1 + int'(tests_a.random_below(2));
        if (pulses == 2) pairs++;
        else singles++;
        u_tester.capture(pulses, 1'b0);
        if (tests_a.random_below(3) == 0) begin
          u_tester.idle(1 + int'(tests_a.random_below(2)));
          pulses = 3 - pulses;
          if (pulses == 2) pairs++;
          else singles++;
          u_tester.capture(pulses, 1'b0);
        end
        u_tester.idle(2 + int'(tests_a.random_below(3)));
        check_tester_edges($sformatf("pattern %0d", index));
      end
      u_tester.idle(8);
      check_tester_edges("last window");

      check(u_tester.so_pending() == 0, $sformatf("%0d scan-out samples never compared",
                                                   u_tester.so_pending()));
      check(u_tester.so_errors == 0, $sformatf("%0d ate_so mismatches, first: %s",
                                               u_tester.so_errors, u_tester.so_first_error));
      check(u_tester.so_samples >= (windows - short_windows) * CHAIN_LEN,
            $sformatf("%0d unload samples compared in %0d windows", u_tester.so_samples, windows));
      check(u_tester.so_ones > CHAIN_LEN, $sformatf("only %0d unload samples carried a 1",
                                                    u_tester.so_ones));
      check(unencodable == lbist_ref_ate_unencodable(),
            $sformatf("%0d patterns unencodable, the model counts %0d", unencodable,
                      lbist_ref_ate_unencodable()));
      check(unencodable > 0, "no pattern was unencodable");
      check(encoded_high > 0, "no pattern of 300 care bits or more encoded");
      check(short_windows == 2, $sformatf("%0d windows cut short", short_windows));
      check(extra_chains > 10, $sformatf("only %0d chains masked on top of the model's masks",
                                         extra_chains));
      check(held_captures > 0 && pairs > 0 && singles > 0,
            $sformatf("%0d windows with ate_capture held, %0d pairs, %0d single pulses",
                      held_captures, pairs, singles));
      check(follow_errors == 0 && follow_cycles > 0,
            $sformatf("cut_se off ate_se in %0d of %0d cycles", follow_errors, follow_cycles));
      follow_on = 1'b0;
      steps.read_status(status);
      check(!status_busy(status) && status_phase(status) == PHASE_ATE && !status_pin_alarm(status)
            && lbist_done === 1'b0, $sformatf("STATUS %08h after the windows", status));
      u_tester.so_stop();
      $display("cycle %0d: %0d windows, %0d unencodable, %0d samples", cycle, windows, unencodable,
               u_tester.so_samples);
    endtask

    // BYPASS STATE
    // Two sessions, each after its own reset. The first leaves random bits in the link and
    // scan-out flops, so the first unload of the second shows whether the reset cleared them.
    task test_ate_bypass();
      longint      r;
      int          shifts;
      int          count;
      int          pulses;
      int          captures;
      int          gapped;
      int          gap_every;
      int          gaps;
      int          total_gaps;
      int unsigned samples_before;
      int unsigned ones_before;
      string       label;
      logic [31:0] status;

      u_tester.seed_random(tests_a.next_random());
      for (int session = 0; session < 2; session++) begin
        label = $sformatf("bypass session %0d", session);
        lbist_ref_bypass_reset();
        ate_reset(label, 1'b1, r);
        samples_before = u_tester.so_samples;
        ones_before = u_tester.so_ones;

        shifts = 0;
        captures = 0;
        gapped = 0;
        total_gaps = 0;
        while (shifts < STAGES + 800) begin
          count = 40 + int'(tests_a.random_below(360));
          gap_every = 0;
          if (tests_a.random_below(3) == 0) begin
            gap_every = 3 + int'(tests_a.random_below(20));
            gapped++;
          end
          u_tester.bypass_shift(count, gap_every, gaps);
          shifts += count;
          total_gaps += gaps;
          if (tests_a.random_below(4) == 0) begin
            // A pause without a capture
            u_tester.idle(1 + int'(tests_a.random_below(3)));
            continue;
          end
          u_tester.idle(1 + int'(tests_a.random_below(3)));
          pulses = 1 + int'(tests_a.random_below(2));
          u_tester.capture(pulses, 1'b1);
          captures++;
          if (tests_a.random_below(3) == 0) begin
            u_tester.idle(1 + int'(tests_a.random_below(2)));
            u_tester.capture(3 - pulses, 1'b1);
            captures++;
          end
          u_tester.idle(1 + int'(tests_a.random_below(3)));
          check_tester_edges($sformatf("%s, after %0d shifts", label, shifts));
        end
        u_tester.idle(6);
        check_tester_edges($sformatf("%s, last shifts", label));

        check(u_tester.so_pending() == 0, $sformatf("%s: %0d scan-out values never compared",
                                                     label, u_tester.so_pending()));
        check(u_tester.so_errors == 0, $sformatf("%s: %0d ate_so mismatches, first: %s", label,
                                                 u_tester.so_errors, u_tester.so_first_error));
        check(u_tester.so_samples - samples_before == shifts,
              $sformatf("%s: %0d scan-out values for %0d shifts", label,
                        u_tester.so_samples - samples_before, shifts));
        check(u_tester.so_ones - ones_before > 100,
              $sformatf("%s: only %0d scan-out values carried a 1", label,
                        u_tester.so_ones - ones_before));
        check(shifts > STAGES && captures >= 3 && gapped > 0 && total_gaps > 0,
              $sformatf("%s: %0d shifts through %0d stages, %0d captures, %0d bursts with %0d gaps",
                        label, shifts, STAGES, captures, gapped, total_gaps));
        check(follow_errors == 0 && follow_cycles > 0,
              $sformatf("%s: cut_se off ate_se in %0d of %0d cycles", label, follow_errors,
                        follow_cycles));
        follow_on = 1'b0;
        steps.read_status(status);
        check(!status_busy(status) && status_phase(status) == PHASE_ATE &&
              status_ate_bypass(status) && !status_pin_alarm(status),
              $sformatf("%s: STATUS %08h after the shifts", label, status));
        u_tester.so_stop();
        $display("cycle %0d: %s, %0d bypass shifts, %0d gaps, %0d capture groups", cycle, label,
                 shifts, total_gaps, captures);
      end
    endtask

    // REGISTER SNAPSHOTS
    localparam int SNAP_REGS = 12 + MASK_WORDS;

    // Tester pins, numbered as the tester's glitch task takes them
    localparam int ATE_PIN_MODE = 0;
    localparam int ATE_PIN_BYPASS = 1;
    localparam int ATE_PIN_SE = 2;
    localparam int ATE_PIN_CAPTURE = 3;
    localparam int ATE_PIN_SI = 4;

    function logic [11:0] snap_addr(input int index);
      case (index)
        0: return REG_ID;
        1: return REG_GEOMETRY;
        2: return REG_WIDTHS;
        3: return REG_CONFIG;
        4: return REG_PATTERNS;
        5: return REG_SEED;
        6: return REG_EXPECT;
        7: return REG_STATUS;
        8: return REG_SIGNATURE;
        9: return REG_PROGRESS;
        10: return REG_IRQ_STATUS;
        11: return REG_IRQ_ENABLE;
        default: return REG_CHAIN_MASK + 12'(4 * (index - 12));
      endcase
    endfunction

    task snapshot(output logic [31:0] values[SNAP_REGS]);
      for (int i = 0; i < SNAP_REGS; i++) steps.read_reg(snap_addr(i), values[i]);
    endtask

    // Every register as saved, but for the bits in `allowed` of STATUS and IRQ_STATUS. In a
    // run STATUS, SIGNATURE and PROGRESS move on their own and are left out.
    task check_unchanged(input string label, input logic [31:0] saved[SNAP_REGS],
                         input logic [31:0] status_allowed = '0,
                         input logic [31:0] irq_allowed = '0, input bit running = 1'b0);
      logic [31:0] current[SNAP_REGS];
      logic [31:0] allowed;
      snapshot(current);
      for (int i = 0; i < SNAP_REGS; i++) begin
        allowed = i == 7 ? status_allowed : i == 10 ? irq_allowed : '0;
        if (running && (i == 7 || i == 8 || i == 9)) allowed = '1;
        check(((current[i] ^ saved[i]) & ~allowed) == 0,
              $sformatf("%s: register 0x%03h changed from %08h to %08h", label, snap_addr(i),
                        saved[i], current[i]));
      end
    endtask

    // Mission state after a reset without key-on, once its exit sequence is over
    task mission_reset(output longint r);
      u_tester.set_mode(1'b0, 1'b0);
      steps.reset_dut(3, 1'b0);
      r = reset_release;
      steps.wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);
    endtask

    // PIN GLITCHES
    // One-cycle glitch on a mode pin in cycle g. Returns the cycle in which irq rose.
    task glitch_mode_pin(input int pin, output longint latency);
      longint g;
      g = longint'(cycle);
      u_tester.glitch(pin);
      latency = -1;
      for (int i = 0; i < 8 && latency < 0; i++) begin
        if (irq === 1'b1) latency = longint'(cycle) - g;
        else steps.wait_cycles(1);
      end
    endtask

    task expect_alarm(input string label, input bit alarm, input bit irq_alarm);
      logic [31:0] status;
      logic [31:0] value;
      steps.read_status(status);
      check(status_pin_alarm(status) == alarm,
            $sformatf("%s: STATUS.PIN_ALARM %0d", label, status_pin_alarm(status)));
      check(!status_ate_mode(status) && !status_ate_bypass(status) && !status_busy(status) &&
            status_phase(status) == PHASE_IDLE,
            $sformatf("%s: STATUS %08h", label, status));
      steps.read_reg(REG_IRQ_STATUS, value);
      check(value[31:2] == 0 && value[1] == irq_alarm, $sformatf("%s: IRQ_STATUS %08h", label,
                                                                value));
    endtask

    task test_pin_glitch_mission();
      longint      r;
      longint      latency;
      longint      first_latency;
      longint      g;
      logic [31:0] value;
      longint      start;
      int          errors;
      logic [31:0] saved[SNAP_REGS];
      logic [31:0] status;
      bit          err;

      u_tester.seed_random(tests_a.next_random());
      mission_reset(r);
      steps.write_reg(REG_IRQ_ENABLE, 32'h2);
      snapshot(saved);
      check(!status_pin_alarm(saved[7]) && saved[10] == 0 && irq === 1'b0,
            $sformatf("STATUS %08h, IRQ_STATUS %08h, irq %b before the glitches", saved[7],
                      saved[10], irq));

      // ate_mode for one cycle
      u_tester.so_start(1'b0);
      edge_log_start();
      start = longint'(cycle);
      watch_start();
      // The alarm bits are written at the edge that ends the glitch cycle g, so they read 1
      // from g + 1 and irq follows in g + 2. A read in cycle g still sees no alarm.
      steps.wait_cycles(5 + int'(tests_a.random_below(20)));
      g = longint'(cycle) + 1;
      fork
        begin
          steps.wait_cycles(1);
          glitch_mode_pin(ATE_PIN_MODE, first_latency);
        end
        tests_a.status_at(g, status);
      join
      check(!status_pin_alarm(status), $sformatf("STATUS %08h in the glitch cycle", status));
      check(first_latency == 2, $sformatf("irq %0d cycles after a glitch on ate_mode",
                                          first_latency));
      steps.wait_cycles(3);
      check_unchanged("ate_mode glitch", saved, ALARM_BIT, IRQ_ALARM);
      expect_alarm("ate_mode glitch", 1'b1, 1'b1);

      // Cleared, the interrupt falls two cycles after the access and the alarm stays
      steps.apb_write(REG_IRQ_STATUS, IRQ_ALARM, err);
      check(!err, "IRQ_STATUS clear refused");
      check(irq === 1'b1, "irq fell in the cycle after the IRQ_STATUS write");
      steps.wait_cycles(1);
      check(irq === 1'b0, $sformatf("irq %b two cycles after the IRQ_STATUS write", irq));
      expect_alarm("alarm cleared", 1'b1, 1'b0);

      // ate_bypass for one cycle
      steps.wait_cycles(int'(tests_a.random_below(10)));
      fork
        glitch_mode_pin(ATE_PIN_BYPASS, latency);
        steps.read_reg(REG_IRQ_STATUS, value);
      join
      check(value == IRQ_ALARM, $sformatf("IRQ_STATUS %08h in the cycle after the glitch", value));
      check(latency == 2, $sformatf("irq %0d cycles after a glitch on ate_bypass", latency));
      steps.wait_cycles(3);
      expect_alarm("ate_bypass glitch", 1'b1, 1'b1);
      steps.write_reg(REG_IRQ_STATUS, IRQ_ALARM);

      // The scan pins are no mode pins and raise nothing in mission state
      u_tester.glitch(ATE_PIN_SE);
      steps.wait_cycles(2);
      u_tester.glitch(ATE_PIN_CAPTURE);
      steps.wait_cycles(2);
      u_tester.glitch(ATE_PIN_SI);
      steps.wait_cycles(6);
      check(irq === 1'b0, "irq after glitches on the scan pins");
      expect_alarm("scan pin glitches", 1'b1, 1'b0);
      check_unchanged("all glitches", saved, ALARM_BIT, '0);

      // The CUT clock ran free with the CUT outputs still
      watch_on = 1'b0;
      check(watch_errors == 0 && watch_cycles > 40,
            $sformatf("mission outputs changed in %0d of %0d cycles", watch_errors, watch_cycles));
      errors = 0;
      while (edge_log.size() > 0 && longint'(edge_log[0].at) < start) void'(edge_log.pop_front());
      for (longint at = start; at < longint'(cycle) - 2; at++) begin
        if (edge_log.size() == 0 || longint'(edge_log[0].at) != at) errors++;
        else void'(edge_log.pop_front());
      end
      check(errors == 0, $sformatf("CUT clock missed %0d edges in mission state", errors));
      edge_log_on = 1'b0;
      check(u_tester.so_errors == 0, $sformatf("ate_so not 0 in mission state: %s",
                                               u_tester.so_first_error));
      u_tester.so_stop();

      tests_a.passing_run("run after the glitches", tests_a.make_profile(3, 1, 2, 2));
      steps.read_status(status);
      check(status_pin_alarm(status), "STATUS.PIN_ALARM lost after a run");

      // A reset clears the alarm. A glitch in cycle r is not latched but raises the alarm.
      u_tester.set_mode(1'b0, 1'b0);
      steps.reset_dut(3, 1'b0);
      r = reset_release;
      fork
        u_tester.glitch(ATE_PIN_BYPASS);
        tests_a.status_at(r + 1, status);
      join
      check(!status_ate_bypass(status) && !status_ate_mode(status) && status_busy(status) &&
            status_phase(status) == PHASE_EXIT_SETTLE,
            $sformatf("STATUS %08h after a glitch in cycle r", status));
      steps.wait_until(r + 6);
      steps.read_status(status);
      check(status_pin_alarm(status) && !status_ate_bypass(status),
            $sformatf("STATUS %08h: glitch in cycle r did not raise the alarm", status));
      steps.wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);
      check(u_mon.exit_after_reset && u_mon.exit_start == r + 1 &&
            u_mon.exit_end == r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 2 &&
            u_mon.exit_reset_edges == CUT_RST_CYCLES + 1,
            $sformatf("exit sequence from %0d to %0d with %0d reset edges after the glitch",
                      u_mon.exit_start, u_mon.exit_end, u_mon.exit_reset_edges));
      check(cut_test_mode === 1'b0 && cut_se === 1'b0 && cut_rst_n === 1'b1,
            "mission state not reached after the glitch in cycle r");
      expect_alarm("glitch in cycle r", 1'b1, 1'b1);

      // Inside the exit sequence a glitch leaves the sequence as it is
      mission_reset(r);
      expect_alarm("after a reset", 1'b0, 1'b0);
      u_tester.set_mode(1'b0, 1'b0);
      steps.reset_dut(3, 1'b0);
      r = reset_release;
      steps.wait_until(r + 4);
      u_tester.glitch(ATE_PIN_MODE);
      steps.wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);
      check(u_mon.exit_start == r + 1 && u_mon.exit_end == r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 2
            && u_mon.exit_reset_edges == CUT_RST_CYCLES + 1,
            "exit sequence changed by a glitch inside it");
      expect_alarm("glitch in the exit sequence", 1'b1, 1'b1);
    endtask

    // Every ATE pin toggles at random through a software run and a key-on run
    task test_pin_glitch_keyon();
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] status;
      longint      r;
      int unsigned flips;
      int unsigned keyon_flips;
      bit          toggling;

      u_tester.seed_random(tests_a.next_random());
      mission_reset(r);
      steps.write_reg(REG_IRQ_ENABLE, 32'h3);
      profile = tests_a.make_profile(6, 1, 2, 2);
      signature = tests_a.model_signature(profile);
      check(lbist_ref_run_unknown() == 0, "model signature unknown");
      u_tester.so_start(1'b0);
      fork
        tests_a.software_run("software run with the ATE pins toggling", profile, signature,
                             CAUSE_PASS, signature);
        u_tester.toggle(int'(tests_a.model_run_cycles(profile)), 5'b11111, 1'b0, 1'b0, flips);
      join
      check(flips > 10, $sformatf("only %0d mode pin pulses", flips));
      steps.read_status(status);
      check(status_pin_alarm(status), $sformatf("STATUS %08h: no alarm", status));
      check(irq === 1'b1, "irq low with DONE and ALARM pending");
      check(u_mon.violations == 0, "monitor found the run's protocol broken");

      // Key-on run of the reset profile. The pins hold their levels through the reset and
      // toggle from cycle r until the run ends.
      toggling = 1'b1;
      fork
        begin
          tests_a.test_keyon_default();
          toggling = 1'b0;
        end
        begin
          @(posedge rst_n);
          #1;
          keyon_flips = 0;
          while (toggling) begin
            u_tester.toggle(64, 5'b11111, 1'b0, 1'b0, flips);
            keyon_flips += flips;
          end
        end
      join
      check(keyon_flips > 1000, $sformatf("only %0d mode pin pulses in the key-on run",
                                          keyon_flips));
      steps.read_status(status);
      check(status_pin_alarm(status) && status_keyon(status) &&
            status_result(status) == RESULT_PASS,
            $sformatf("STATUS %08h after the key-on run with the pins toggling", status));
      check(u_tester.so_errors == 0, $sformatf("ate_so not 0 in mission state: %s",
                                               u_tester.so_first_error));
      u_tester.so_stop();
    endtask

    // APB TIMING
    task test_apb_first_access();
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] value;
      logic [31:0] status;
      longint      r;
      longint      x;
      longint      d;
      longint      reset_start;
      bit          err;
      int          errors;

      // PREADY low through the reset and in cycle r, high from r + 1
      pready_trace.delete();
      pready_on = 1'b1;
      apb_idle_on = 1'b1;
      steps.wait_cycles(2);
      reset_start = longint'(cycle);
      steps.reset_dut(5, 1'b0);
      r = reset_release;
      steps.apb_read(REG_ID, value, err);
      check(last_access == r + 1, $sformatf("first read in access phase %0d, r + 1 = %0d expected",
                                            last_access, r + 1));
      check(!err && value == 32'h4C42_0100, $sformatf("first read of ID: %08h, error %0d", value,
                                                      err));
      steps.wait_cycles(30);
      pready_on = 1'b0;
      errors = 0;
      for (longint at = reset_start; at < longint'(cycle) - 1; at++) begin
        if (!pready_trace.exists(at) || pready_trace[at] !== (at > r)) begin
          errors++;
          if (errors <= 5) $error("apb_pready %b in cycle %0d, r = %0d", pready_trace[at], at, r);
        end
      end
      check(errors == 0, $sformatf("apb_pready off in %0d cycles around the reset", errors));

      // A write as the first access after a reset. IRQ_ENABLE, because the configuration is
      // refused while the exit sequence keeps STATUS.BUSY high.
      steps.reset_dut(2, 1'b0);
      r = reset_release;
      steps.apb_write(REG_IRQ_ENABLE, 32'h1, err);
      check(!err && last_access == r + 1, $sformatf("first write in %0d refused %0d", last_access,
                                                    err));
      steps.read_reg(REG_IRQ_ENABLE, value);
      check(value == 32'h1, $sformatf("IRQ_ENABLE %08h after the first write", value));
      steps.wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);

      // A read whose access phase is the cycle d in which lbist_done rises
      profile = tests_a.make_profile(2, 1, 2, 1);
      signature = tests_a.model_signature(profile);
      steps.start_run(profile, signature, x);
      d = x + 2 + tests_a.model_run_cycles(profile);
      steps.wait_until(d - 1);
      check(lbist_done === 1'b0 && irq === 1'b0, "lbist_done or irq up before cycle d");
      steps.read_reg(REG_IRQ_STATUS, value);
      check(last_access == d && value == 32'h1,
            $sformatf("IRQ_STATUS %08h in access phase %0d, d = %0d", value, last_access, d));
      check(lbist_done === 1'b1 && irq === 1'b1, $sformatf("lbist_done %b, irq %b in cycle d + 1",
                                                           lbist_done, irq));
      steps.read_reg(REG_SIGNATURE, value);
      check(value == signature, $sformatf("SIGNATURE %08h, model %08h", value, signature));
      steps.write_reg(REG_IRQ_STATUS, 32'h1);

      // A second run, and a third with START set up in the cycle d of the second
      profile = tests_a.make_profile(2, 2, 1, 2);
      signature = tests_a.model_signature(profile);
      steps.write_reg(REG_CONFIG,
                      config_word(profile.shift_div, profile.se_settle, profile.pulses));
      steps.write_reg(REG_PATTERNS, profile.patterns);
      steps.write_reg(REG_SEED, profile.seed);
      steps.write_reg(REG_EXPECT, signature);
      steps.apb_write(REG_CTRL, CTRL_START, err);
      check(!err, "START refused");
      x = last_access;
      d = x + 2 + tests_a.model_run_cycles(profile);
      steps.wait_cycles(1);
      steps.wait_done(tests_a.model_run_cycles(profile) + 100);
      check(longint'(cycle) == d, $sformatf("lbist_done in cycle %0d, %0d expected", cycle, d));
      steps.apb_write(REG_CTRL, CTRL_START, err);
      check(!err && last_access == d + 1,
            $sformatf("START in access phase %0d, setup in d = %0d, refused %0d", last_access, d,
                      err));
      x = last_access;
      check(lbist_done === 1'b1, "lbist_done fell before cycle a");
      steps.wait_cycles(1);
      check(lbist_done === 1'b0, $sformatf("lbist_done %b in cycle a", lbist_done));
      d = x + 2 + tests_a.model_run_cycles(profile);
      steps.wait_done(tests_a.model_run_cycles(profile) + 100);
      check(longint'(cycle) == d, $sformatf("second lbist_done in cycle %0d, %0d expected", cycle,
                                            d));
      tests_a.check_outcome("run started in cycle d", CAUSE_PASS, signature);
      tests_a.check_complete_run("run started in cycle d", profile, x + 2);

      // STATUS read in cycle d
      profile = tests_a.make_profile(1, 1, 1, 1);
      signature = tests_a.model_signature(profile);
      steps.start_run(profile, signature ^ 32'h8000_0000, x);
      d = x + 2 + tests_a.model_run_cycles(profile);
      tests_a.status_at(d, status);
      check(!status_busy(status) && status_done(status) && status_result(status) == RESULT_FAIL &&
            status_cause(status) == CAUSE_MISMATCH,
            $sformatf("STATUS %08h in cycle d of a failing run", status));
      check_apb_idle();
    endtask

    // APB ERRORS
    // A refused access returns PSLVERR and every register reads as before
    task refused_write(input string label, input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input bit running = 1'b0);
      logic [31:0] saved[SNAP_REGS];
      bit          err;
      snapshot(saved);
      steps.apb_write(addr, data, err, strb);
      check(err, $sformatf("%s: write of %08h to 0x%03h with strobes %b accepted", label, data,
                           addr, strb));
      check_unchanged(label, saved, '0, '0, running);
    endtask

    task refused_read(input string label, input logic [11:0] addr);
      logic [31:0] value;
      bit          err;
      steps.apb_read(addr, value, err);
      check(err, $sformatf("%s: read of 0x%03h accepted", label, addr));
    endtask

    // No run follows: no CUT clock stop, cut_se low and STATUS idle
    task check_no_run(input string label, input int unsigned runs_before);
      logic [31:0] status;
      edge_log_start();
      steps.wait_cycles(12);
      steps.read_status(status);
      check(!status_busy(status) && status_cause(status) != CAUSE_RUNNING,
            $sformatf("%s: STATUS %08h", label, status));
      check(u_mon.runs == runs_before, $sformatf("%s: the monitor saw a run start", label));
      check(edge_log.size() >= 12, $sformatf("%s: the CUT clock stopped, %0d edges in 12 cycles",
                                             label, edge_log.size()));
      foreach (edge_log[i])
        check(edge_log[i].se === 1'b0 && edge_log[i].test_mode === 1'b0,
              $sformatf("%s: CUT edge in cycle %0d with cut_se %b, cut_test_mode %b", label,
                        edge_log[i].at, edge_log[i].se, edge_log[i].test_mode));
      edge_log_on = 1'b0;
    endtask

    task refused_start(input string label, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      int unsigned runs_before;
      runs_before = u_mon.runs;
      refused_write(label, REG_CTRL, data, strb);
      check_no_run(label, runs_before);
    endtask

    task check_reset_values(input string label);
      logic [31:0] value;
      logic [31:0] expected;
      for (int i = 0; i < SNAP_REGS; i++) begin
        case (i)
          0: expected = 32'h4C42_0100;
          1: expected = {16'(CHAIN_LEN), 16'(CHAINS)};
          2: expected = {8'(CUT_RST_CYCLES), 8'(MISR_W), 8'(PRPG_W), 8'(CHANNELS)};
          3: expected = config_word(KEYON_SHIFT_DIV, KEYON_SE_SETTLE, KEYON_CAPTURE_PULSES);
          4: expected = KEYON_PATTERNS;
          5: expected = KEYON_SEED;
          6: expected = TB_KEYON_EXPECT;
          7: expected = {28'b0, RESULT_FAIL, 2'b00};
          8, 9, 10, 11: expected = '0;
          default: expected = TB_KEYON_MASK[32*(i-12)+:32];
        endcase
        steps.read_reg(snap_addr(i), value);
        check(value == expected, $sformatf("%s: register 0x%03h reads %08h, %08h expected", label,
                                           snap_addr(i), value, expected));
      end
      steps.read_reg(REG_CTRL, value);
      check(value == 0, $sformatf("%s: CTRL reads %08h", label, value));
    endtask

    task test_apb_errors();
      profile_t    profile;
      logic [31:0] signature;
      logic [31:0] value;
      logic [31:0] saved[SNAP_REGS];
      logic [31:0] status;
      logic [3:0]  strb;
      longint      r;
      longint      x;
      longint      d;
      bit          err;
      int unsigned runs_before;
      int          open_chain;

      // Reset values, after the exit sequence
      apb_idle_on = 1'b1;
      mission_reset(r);
      check_reset_values("reset");

      // Strobes
      for (int i = 0; i < 6; i++) begin
        do strb = 4'(tests_a.random_below(16)); while (strb == 4'hF);
        if (i == 0) strb = 4'h0;
        refused_write($sformatf("CONFIG with strobes %b", strb), REG_CONFIG, 32'h0000_0133, strb);
      end
      refused_write("PATTERNS with a strobe low", REG_PATTERNS, 32'h0000_0007, 4'h7);
      refused_write("SEED with a strobe low", REG_SEED, 32'h1234_5678, 4'hE);
      refused_write("EXPECT with a strobe low", REG_EXPECT, 32'h1234_5678, 4'hB);
      refused_write("CHAIN_MASK with a strobe low", REG_CHAIN_MASK, 32'hFFFF_FFFF, 4'hD);
      refused_write("IRQ_ENABLE with a strobe low", REG_IRQ_ENABLE, 32'h3, 4'h1);
      refused_start("START with a strobe low", CTRL_START, 4'h7);

      // Unmapped addresses and read-only registers
      foreach (UNMAPPED[i]) begin
        refused_write("unmapped", UNMAPPED[i], 32'hFFFF_FFFF);
        refused_read("unmapped", UNMAPPED[i]);
      end
      refused_write("ID", REG_ID, 32'h0);
      refused_write("GEOMETRY", REG_GEOMETRY, 32'h0);
      refused_write("WIDTHS", REG_WIDTHS, 32'hFFFF_FFFF);
      refused_write("STATUS", REG_STATUS, 32'hFFFF_FFFF);
      refused_write("SIGNATURE", REG_SIGNATURE, 32'hFFFF_FFFF);
      refused_write("PROGRESS", REG_PROGRESS, 32'hFFFF_FFFF);

      // Address bits 1:0 are ignored
      steps.apb_read(REG_PATTERNS | 12'h3, value, err);
      check(!err && value == KEYON_PATTERNS, $sformatf("PATTERNS at 0x%03h: %08h, error %0d",
                                                       REG_PATTERNS | 12'h3, value, err));

      // CTRL words
      refused_start("CTRL wrong key", {16'hB156, 16'h0001});
      refused_start("CTRL key zero", 32'h0000_0001);
      refused_start("CTRL key swapped", {16'h57B1, 16'h0001});
      refused_start("CTRL START and ABORT", {CTRL_KEY, 16'h0003});
      refused_start("CTRL neither bit", {CTRL_KEY, 16'h0000});
      refused_start("CTRL other bits only", {CTRL_KEY, 16'h00F0});
      refused_write("ABORT with no run", REG_CTRL, CTRL_ABORT);

      // START with a zero field, each stored by its write
      steps.write_reg(REG_PATTERNS, 32'h0);
      steps.read_reg(REG_PATTERNS, value);
      check(value == 0, $sformatf("PATTERNS %08h after a write of 0", value));
      refused_start("START with PATTERNS 0", CTRL_START);
      steps.write_reg(REG_PATTERNS, 32'h3);
      steps.write_reg(REG_SEED, 32'h0);
      steps.read_reg(REG_SEED, value);
      check(value == 0, $sformatf("SEED %08h after a write of 0", value));
      refused_start("START with SEED 0", CTRL_START);
      steps.write_reg(REG_SEED, tests_a.random_seed());
      steps.write_reg(REG_CONFIG, config_word(1, SE_SETTLE_MIN - 1, 1));
      steps.read_reg(REG_CONFIG, value);
      check(value == config_word(1, SE_SETTLE_MIN - 1, 1),
            $sformatf("CONFIG %08h after SE_SETTLE %0d", value, SE_SETTLE_MIN - 1));
      refused_start("START with SE_SETTLE below SE_SETTLE_MIN", CTRL_START);

      // START with every chain masked, the mask stored by its writes. One open chain is enough.
      steps.write_reg(REG_CONFIG, config_word(1, SE_SETTLE_MIN, 1));
      steps.set_chain_mask('1);
      for (int k = 0; k < MASK_WORDS; k++) begin
        steps.read_reg(REG_CHAIN_MASK + 12'(4 * k), value);
        check(value == 32'hFFFF_FFFF, $sformatf("CHAIN_MASK[%0d] %08h after a write of ones", k,
                                                value));
      end
      refused_start("START with every chain masked", CTRL_START);
      do open_chain = int'(tests_a.random_below(CHAINS));
      while (u_cut.unknown_chains()[open_chain]);
      steps.set_chain_mask(~(CHAINS'(1) << open_chain));
      tests_a.passing_run($sformatf("only chain %0d open", open_chain),
                          tests_a.make_profile(2, 1, SE_SETTLE_MIN, 1));
      steps.set_chain_mask(TB_KEYON_MASK);
      steps.write_reg(REG_IRQ_STATUS, 32'h1);

      // During a run: reads return the values, writes of the configuration, START and a wrong
      // ABORT are refused, and the run ends as the model says
      steps.write_reg(REG_IRQ_ENABLE, 32'h1);
      profile = tests_a.make_profile(10, 1, 3, 2);
      signature = tests_a.model_signature(profile);
      steps.set_chain_mask(TB_KEYON_MASK);
      steps.start_run(profile, signature, x);
      d = x + 2 + tests_a.model_run_cycles(profile);
      snapshot(saved);
      check(status_busy(saved[7]), "STATUS.BUSY low during the run");
      check(saved[3] == config_word(profile.shift_div, profile.se_settle, profile.pulses) &&
            saved[4] == profile.patterns && saved[5] == profile.seed && saved[6] == signature,
            "configuration read during the run differs from the writes");
      refused_write("CONFIG in a run", REG_CONFIG, config_word(8, 1, 1), 4'hF, 1'b1);
      refused_write("PATTERNS in a run", REG_PATTERNS, 32'h1, 4'hF, 1'b1);
      refused_write("SEED in a run", REG_SEED, 32'h1, 4'hF, 1'b1);
      refused_write("EXPECT in a run", REG_EXPECT, ~signature, 4'hF, 1'b1);
      for (int k = 0; k < MASK_WORDS; k++)
        refused_write($sformatf("CHAIN_MASK[%0d] in a run", k), REG_CHAIN_MASK + 12'(4 * k),
                      32'hFFFF_FFFF, 4'hF, 1'b1);
      refused_write("START in a run", REG_CTRL, CTRL_START, 4'hF, 1'b1);
      refused_write("ABORT with a wrong key in a run", REG_CTRL, {16'h0000, 16'h0002}, 4'hF,
                    1'b1);
      steps.write_reg(REG_IRQ_ENABLE, 32'h3);
      steps.read_reg(REG_IRQ_ENABLE, value);
      check(value == 32'h3, $sformatf("IRQ_ENABLE %08h written in a run", value));
      steps.write_reg(REG_IRQ_ENABLE, 32'h1);
      check(longint'(cycle) < d - 4, "the run ended before the refused writes were over");

      // IRQ_STATUS.DONE reads 1 from cycle d, so hardware sets it at the edge that ends cycle
      // d - 1. A clear whose access phase is d - 1 meets the set and leaves the bit set. irq
      // follows one cycle after the bit.
      steps.wait_until(d - 2);
      steps.apb_write(REG_IRQ_STATUS, 32'h1, err);
      check(!err && last_access == d - 1, $sformatf("IRQ_STATUS clear in %0d, d = %0d", last_access,
                                                    d));
      check(lbist_done === 1'b1 && irq === 1'b0,
            $sformatf("lbist_done %b, irq %b in cycle d", lbist_done, irq));
      steps.wait_cycles(1);
      check(irq === 1'b1, "irq low in cycle d + 1");
      steps.read_reg(REG_IRQ_STATUS, value);
      check(value == 32'h1, $sformatf("IRQ_STATUS %08h after a clear in the cycle of the set",
                                      value));
      tests_a.check_outcome("run with refused writes", CAUSE_PASS, signature);
      tests_a.check_complete_run("run with refused writes", profile, x + 2);

      // W1C: zeros and the other bit leave DONE, a one clears it
      steps.write_reg(REG_IRQ_STATUS, 32'h0);
      steps.write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFE);
      steps.read_reg(REG_IRQ_STATUS, value);
      check(value == 32'h1, $sformatf("IRQ_STATUS %08h after writes without bit 0", value));
      check(irq === 1'b1, "irq fell without a clear");
      steps.apb_write(REG_IRQ_STATUS, 32'h1, err);
      check(irq === 1'b1, "irq fell in the cycle after the clear");
      steps.wait_cycles(1);
      check(irq === 1'b0, "irq still high two cycles after the clear");
      steps.read_reg(REG_IRQ_STATUS, value);
      check(value == 32'h0, $sformatf("IRQ_STATUS %08h after the clear", value));
      check(lbist_done === 1'b1, "lbist_done fell with IRQ_STATUS");

      // irq two cycles after the access that enables a pending bit
      steps.write_reg(REG_IRQ_ENABLE, 32'h0);
      tests_a.passing_run("run with the interrupt off", tests_a.make_profile(2, 1, 1, 1));
      check(irq === 1'b0, "irq with IRQ_ENABLE 0");
      steps.apb_write(REG_IRQ_ENABLE, 32'h1, err);
      check(irq === 1'b0, "irq in the cycle after the IRQ_ENABLE write");
      steps.wait_cycles(1);
      check(irq === 1'b1, "irq low two cycles after the IRQ_ENABLE write");
      steps.write_reg(REG_IRQ_STATUS, 32'h1);

      // The outcome is fixed in cycle d - 1, where STATUS.BUSY still reads 1, so an ABORT or a
      // START whose access phase is there is refused. A START in cycle d is taken.
      profile = tests_a.make_profile(1, 1, 2, 2);
      signature = tests_a.model_signature(profile);
      steps.start_run(profile, signature, x);
      d = x + 2 + tests_a.model_run_cycles(profile);
      tests_a.abort_at(d - 1, err);
      check(err, "ABORT in cycle d - 1 accepted");
      steps.wait_done(100);
      check(longint'(cycle) == d, $sformatf("lbist_done in cycle %0d after an ABORT in d - 1, %0d",
                                            cycle, d));
      tests_a.check_outcome("ABORT refused in cycle d - 1", CAUSE_PASS, signature);
      tests_a.check_complete_run("ABORT refused in cycle d - 1", profile, x + 2);

      steps.start_run(profile, signature, x);
      d = x + 2 + tests_a.model_run_cycles(profile);
      steps.wait_until(d - 2);
      runs_before = u_mon.runs;
      steps.apb_write(REG_CTRL, CTRL_START, err);
      check(err && last_access == d - 1,
            $sformatf("START in cycle %0d, d - 1 = %0d, refused %0d", last_access, d - 1, err));
      check(lbist_done === 1'b1, $sformatf("lbist_done %b in cycle d", lbist_done));
      check_no_run("START in cycle d - 1", runs_before);
      tests_a.check_outcome("START refused in cycle d - 1", CAUSE_PASS, signature);
      tests_a.check_complete_run("START refused in cycle d - 1", profile, x + 2);

      profile = tests_a.make_profile(2, 2, 1, 1);
      signature = tests_a.model_signature(profile);
      steps.start_run(profile, signature, x);
      d = x + 2 + tests_a.model_run_cycles(profile);
      steps.wait_until(d - 1);
      steps.apb_write(REG_CTRL, CTRL_START, err);
      check(!err && last_access == d,
            $sformatf("START in cycle %0d, d = %0d, refused %0d", last_access, d, err));
      x = last_access;
      steps.wait_cycles(1);
      check(lbist_done === 1'b0, $sformatf("lbist_done %b in cycle a of a START in d", lbist_done));
      steps.wait_done(tests_a.model_run_cycles(profile) + 100);
      check(longint'(cycle) == x + 2 + tests_a.model_run_cycles(profile),
            $sformatf("run started in cycle d ended in %0d", cycle));
      tests_a.check_outcome("run started in cycle d", CAUSE_PASS, signature);
      tests_a.check_complete_run("run started in cycle d", profile, x + 2);

      // ABORT in the exit sequence of a reset, then START there (STATUS.BUSY high)
      mission_reset(r);
      runs_before = u_mon.runs;
      u_tester.set_mode(1'b0, 1'b0);
      steps.reset_dut(3, 1'b0);
      r = reset_release;
      steps.apb_write(REG_CTRL, CTRL_ABORT, err);
      check(err, "ABORT accepted in the exit sequence of a reset");
      steps.apb_write(REG_CTRL, CTRL_START, err);
      check(err, "START accepted in the exit sequence of a reset");
      steps.apb_write(REG_CONFIG, config_word(1, 1, 1), err);
      check(err, "CONFIG write accepted in the exit sequence of a reset");
      check(longint'(cycle) < r + KEYON_SE_SETTLE + CUT_RST_CYCLES,
            "the refused accesses ran past the exit sequence");
      tests_a.status_at(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 2, status);
      check(!status_busy(status) && !status_done(status) && status_cause(status) == CAUSE_NONE &&
            status_phase(status) == PHASE_IDLE,
            $sformatf("STATUS %08h in the cycle in which cut_rst_n rises after a reset", status));
      steps.wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);
      check(u_mon.runs == runs_before &&
            u_mon.exit_end == r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 2,
            "exit sequence of the reset changed by the refused accesses");
      check_reset_values("after the refused accesses");

      // ATE states: START and ABORT refused, in the exit sequence and after it
      for (int bypass = 0; bypass < 2; bypass++) begin
        u_tester.set_mode(1'b1, bypass[0]);
        runs_before = u_mon.runs;
        steps.reset_dut(3, 1'b0);
        r = reset_release;
        steps.apb_write(REG_CTRL, CTRL_START, err);
        check(err, $sformatf("START accepted in the exit sequence of ATE state %0d", bypass));
        steps.wait_until(r + KEYON_SE_SETTLE + CUT_RST_CYCLES + 4);
        snapshot(saved);
        check(status_phase(saved[7]) == PHASE_ATE && status_ate_mode(saved[7]) &&
              status_ate_bypass(saved[7]) == bypass[0] && !status_busy(saved[7]),
              $sformatf("STATUS %08h in ATE state", saved[7]));
        refused_write($sformatf("START in ATE state %0d", bypass), REG_CTRL, CTRL_START);
        refused_write($sformatf("ABORT in ATE state %0d", bypass), REG_CTRL, CTRL_ABORT);
        edge_log_start();
        steps.wait_cycles(10);
        check(edge_log.size() == 0 && cut_se === 1'b0 && cut_test_mode === 1'b1 &&
              lbist_done === 1'b0 && u_mon.runs == runs_before,
              $sformatf("ATE state %0d: %0d CUT edges after a refused START", bypass,
                        edge_log.size()));
        edge_log_on = 1'b0;
        steps.write_reg(REG_PATTERNS, 32'h9);
        steps.read_reg(REG_PATTERNS, value);
        check(value == 32'h9, $sformatf("PATTERNS %08h written in ATE state", value));
      end
      u_tester.set_mode(1'b0, 1'b0);
      mission_reset(r);
      tests_a.passing_run("run after the errors", tests_a.make_profile(2, 2, 2, 2));
      check_apb_idle();
    endtask

    // WRONG KEY
    task test_wrong_key_start();
      profile_t    profile;
      logic [31:0] signature;
      logic [15:0] key;
      longint      r;
      longint      x;
      bit          err;
      int unsigned runs_before;

      mission_reset(r);
      profile = tests_a.make_profile(3, 1, 2, 2);
      signature = tests_a.model_signature(profile);
      steps.write_reg(REG_CONFIG,
                      config_word(profile.shift_div, profile.se_settle, profile.pulses));
      steps.write_reg(REG_PATTERNS, profile.patterns);
      steps.write_reg(REG_SEED, profile.seed);
      steps.write_reg(REG_EXPECT, signature);
      for (int i = 0; i < 8; i++) begin
        do key = 16'(tests_a.next_random()); while (key == CTRL_KEY);
        if (i == 0) key = CTRL_KEY ^ 16'h0001;
        if (i == 1) key = CTRL_KEY ^ 16'h8000;
        runs_before = u_mon.runs;
        watch_start();
        refused_start($sformatf("START with key %04h", key), {key, 16'h0001});
        watch_on = 1'b0;
        check(watch_errors == 0, $sformatf("key %04h: CUT outputs changed in %0d cycles", key,
                                           watch_errors));
        check(lbist_done === 1'b0 && lbist_result === RESULT_FAIL,
              $sformatf("key %04h: lbist_done %b, lbist_result %b", key, lbist_done, lbist_result));
      end

      // The right key starts the same profile
      steps.apb_write(REG_CTRL, CTRL_START, err);
      check(!err, "START with the key refused");
      x = last_access;
      steps.wait_cycles(1);
      steps.wait_done(tests_a.model_run_cycles(profile) + 100);
      check(longint'(cycle) == x + 2 + tests_a.model_run_cycles(profile),
            "run length after the wrong keys");
      tests_a.check_outcome("run with the key", CAUSE_PASS, signature);
      tests_a.check_complete_run("run with the key", profile, x + 2);
    endtask

  endclass

  lbist_tests_b tests_b = new();

  // TEST SELECTION
  task automatic run_tests_b(input string name, output bit known);
    known = 1'b1;
    case (name)
      "test_ate_compressed": tests_b.test_ate_compressed();
      "test_ate_bypass": tests_b.test_ate_bypass();
      "test_pin_glitch_mission": tests_b.test_pin_glitch_mission();
      "test_pin_glitch_keyon": tests_b.test_pin_glitch_keyon();
      "test_apb_first_access": tests_b.test_apb_first_access();
      "test_apb_errors": tests_b.test_apb_errors();
      "test_wrong_key_start": tests_b.test_wrong_key_start();
      default: known = 1'b0;
    endcase
  endtask
