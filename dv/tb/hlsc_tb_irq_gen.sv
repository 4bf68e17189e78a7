module hlsc_tb_irq_gen
  import hlsc_pkg::*;
  import hlsc_tb_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_mem_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 lead_sleep,
  input  logic                 trail_sleep,
  output logic [IRQ_EXT_W-1:0] irq_in,
  output logic                 nmi_in
);

  hlsc_tb_irq_knobs knobs;
  hlsc_tb_rng       rng;
  hlsc_tb_mem_model mem;
  int unsigned      events_seen;
  int unsigned      held[IRQ_EXT_W];
  int unsigned      sleep_cycles;
  int unsigned      nmi_left;
  int unsigned      nmi_gap;
  bit               nmi_wfi_done;

  initial begin
    irq_in = '0;
    nmi_in = 1'b0;
  end

  function automatic void acknowledge();
    while (events_seen < mem.dev_events.size()) begin
      hlsc_tb_dev_event_t ev;
      ev = mem.dev_events[events_seen++];
      if (!ev.write || (ev.addr & ~32'd3) != DEV_CMD || !ev.data[31]) continue;
      for (int line = 0; line < IRQ_EXT_W; line++)
        if (ev.data[4:0] == IRQ_CAUSE[line] && irq_in[line] && held[line] >= 2) irq_in[line] = 1'b0;
    end
  endfunction

  // Asynchronous inputs change at the falling edge
  always @(negedge clk) begin
    if (knobs == null) begin
      knobs = get_irq_knobs();
      rng   = new(knobs.seed);
      mem   = mem_model("mem");
    end
    if (!rst_n) begin
      rng.reseed(knobs.seed);
      irq_in       = '0;
      nmi_in       = 1'b0;
      events_seen  = mem.dev_events.size();
      sleep_cycles = 0;
      nmi_left     = 0;
      nmi_gap      = 0;
      nmi_wfi_done = 1'b0;
      foreach (held[i]) held[i] = 0;
    end else if (knobs.enable) begin
      acknowledge();
      sleep_cycles = (lead_sleep || trail_sleep) ? sleep_cycles + 1 : 0;
      for (int line = 0; line < IRQ_EXT_W; line++) begin
        held[line] = irq_in[line] ? held[line] + 1 : 0;
        if (!irq_in[line] && knobs.lines[line] &&
            (rng.below(1000) < knobs.raise_per_mille ||
             (sleep_cycles > knobs.wake_after && rng.chance(20)))) begin
          irq_in[line] = 1'b1;
        end
      end

      // NMI pulses with both levels held long enough
      if (nmi_left > 0) begin
        nmi_left--;
        if (nmi_left == 0) begin
          nmi_in  = 1'b0;
          nmi_gap = knobs.nmi_low_min;
        end
      end else if (nmi_gap > 0) begin
        nmi_gap--;
      end else if (rng.below(1000) < knobs.nmi_per_mille || knobs.nmi_pulses > 0 ||
                   (knobs.nmi_at_wfi && !nmi_wfi_done && lead_sleep && sleep_cycles > 3)) begin
        if (knobs.nmi_at_wfi && lead_sleep) nmi_wfi_done = 1'b1;
        if (knobs.nmi_pulses > 0) knobs.nmi_pulses--;
        nmi_in   = 1'b1;
        nmi_left = rng.range(knobs.nmi_high_min, knobs.nmi_high_max);
      end
    end else begin
      irq_in = '0;
      nmi_in = 1'b0;
    end

    // Exact pulse of a test
    if (rst_n && knobs.pulse_cycles != 0) begin
      if (tb_cycle >= knobs.pulse_at && tb_cycle < knobs.pulse_at + knobs.pulse_cycles) begin
        irq_in |= knobs.pulse_lines;
        if (knobs.pulse_nmi) nmi_in = 1'b1;
      end else if (tb_cycle == knobs.pulse_at + knobs.pulse_cycles) begin
        irq_in &= ~knobs.pulse_lines;
        if (knobs.pulse_nmi) nmi_in = 1'b0;
      end
    end
  end

endmodule
