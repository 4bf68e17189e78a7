// Directed replay cases through trace ingress, interrupt synchronizer and recovery sequencer.
module tb_irq_replay;
  import hlsc_pkg::*;

  localparam int unsigned ERROR_PRINTS = 20;
  localparam int unsigned BOUND = 64;  // the replay progress bound of the specification
  localparam int unsigned HALTED_AFTER = 3;  // cycles from halt_req to halted
  localparam logic [XLEN-1:0] INSN_OTHER = 32'h0000_0013;
  localparam logic [XLEN-1:0] INSN_LOAD = 32'h0000_2083;
  localparam logic [XLEN-1:0] INSN_WFI = 32'h1050_0073;
  localparam logic [XLEN-1:0] INSN_MRET = 32'h3020_0073;
  localparam int unsigned HANDLER = 4;  // records of an NMI handler before its MRET

  // SETTINGS
  string       scenario;
  int unsigned seed;

  // CLOCK AND RESET
  logic        clk = 1'b0;
  logic        rst_n;

  always #5 clk = !clk;

  // DUT
  hlsc_cfg_if cfg_bus ();
  hlsc_rcv_if rcv_bus ();
  hlsc_rec_if lead_rec ();
  hlsc_rec_if trail_rec ();
  hlsc_verify_if verify_bus ();
  hlsc_lead_rd_if lead_rd ();
  hlsc_fence_if fence_bus ();
  hlsc_ctl_if ctl_bus ();
  hlsc_trail_rd_if trail_rd ();
  hlsc_fm_if fm_bus ();
  hlsc_shadow_if shadow_bus ();
  hlsc_fault_if rcv_fault ();
  hlsc_time_if time_bus ();

  // The trailing core of these cases retires no loads
  assign trail_rd.accept = 1'b0;

  logic [          1:0]               lead_valid;
  logic [          1:0][    XLEN-1:0] lead_insn;
  logic [          1:0][    XLEN-1:0] lead_pc;
  logic [          1:0]               lead_trap;
  logic [          1:0][    XLEN-1:0] lead_cause;
  logic [          1:0]               trail_valid;
  logic [          1:0][    XLEN-1:0] trail_insn;
  logic [          1:0][    XLEN-1:0] trail_pc;
  logic [          1:0]               trail_trap;
  logic [          1:0][    XLEN-1:0] trail_cause;
  logic [IRQ_EXT_W-1:0]               irq_in;
  logic                               nmi_in;
  logic [    IRQ_W-1:0]               lead_irq;
  logic                               lead_nmi;
  logic [    IRQ_W-1:0]               trail_irq;
  logic                               trail_nmi;
  logic                               trail_fence_en;
  logic [    SEQ_W-1:0]               trail_fence_seq;
  logic                               lead_fence_en;
  logic [    SEQ_W-1:0]               lead_fence_seq;
  logic                               lead_halt_req;
  logic                               trail_halt_req;
  logic                               lead_halted;
  logic                               trail_halted;
  logic [          1:0]               lead_sl_valid;
  logic [          1:0][SL_IDX_W-1:0] lead_sl_idx;
  logic [          1:0][    XLEN-1:0] lead_sl_data;
  logic [          1:0]               trail_sl_valid;
  logic [          1:0][SL_IDX_W-1:0] trail_sl_idx;
  logic [          1:0][    XLEN-1:0] trail_sl_data;

  hlsc_trace_in #(
      .IS_LEAD(1)
  ) u_trace_lead (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmt_valid   (lead_valid),
      .cmt_pc      (lead_pc),
      .cmt_npc     (lead_pc),
      .cmt_insn    (lead_insn),
      .cmt_rd_we   ('0),
      .cmt_rd      ('0),
      .cmt_rd_val  ('0),
      .cmt_st_we   ('0),
      .cmt_st_addr ('0),
      .cmt_st_data ('0),
      .cmt_st_strb ('0),
      .cmt_csr_we  ('0),
      .cmt_csr_addr('0),
      .cmt_csr_val ('0),
      .cmt_trap    (lead_trap),
      .cmt_cause   (lead_cause),
      .cmt_mtval   ('0),
      .cmt_mstatus ('0),
      .cfg         (cfg_bus),
      .rcv         (rcv_bus),
      .timebase    (time_bus),
      .rec         (lead_rec)
  );

  hlsc_trace_in #(
      .IS_LEAD(0)
  ) u_trace_trail (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmt_valid   (trail_valid),
      .cmt_pc      (trail_pc),
      .cmt_npc     (trail_pc),
      .cmt_insn    (trail_insn),
      .cmt_rd_we   ('0),
      .cmt_rd      ('0),
      .cmt_rd_val  ('0),
      .cmt_st_we   ('0),
      .cmt_st_addr ('0),
      .cmt_st_data ('0),
      .cmt_st_strb ('0),
      .cmt_csr_we  ('0),
      .cmt_csr_addr('0),
      .cmt_csr_val ('0),
      .cmt_trap    (trail_trap),
      .cmt_cause   (trail_cause),
      .cmt_mtval   ('0),
      .cmt_mstatus ('0),
      .cfg         (cfg_bus),
      .rcv         (rcv_bus),
      .timebase    (time_bus),
      .rec         (trail_rec)
  );

  hlsc_irq_sync u_irq_sync (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus),
      .rcv            (rcv_bus),
      .irq_in         (irq_in),
      .nmi_in         (nmi_in),
      .lead_rec       (lead_rec),
      .trail_rec      (trail_rec),
      .trail_rd       (trail_rd),
      .verify         (verify_bus),
      .fence          (fence_bus),
      .ctl            (ctl_bus),
      .lead_rd        (lead_rd),
      .lead_irq       (lead_irq),
      .lead_nmi       (lead_nmi),
      .trail_irq      (trail_irq),
      .trail_nmi      (trail_nmi),
      .trail_fence_en (trail_fence_en),
      .trail_fence_seq(trail_fence_seq)
  );

  hlsc_recovery u_recovery (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_bus),
      .rcv           (rcv_bus),
      .fm            (fm_bus),
      .ctl           (ctl_bus),
      .fence         (fence_bus),
      .shadow        (shadow_bus),
      .lead_rec      (lead_rec),
      .trail_rec     (trail_rec),
      .fault         (rcv_fault),
      .lead_fence_en (lead_fence_en),
      .lead_fence_seq(lead_fence_seq),
      .lead_halt_req (lead_halt_req),
      .lead_halted   (lead_halted),
      .lead_sl_valid (lead_sl_valid),
      .lead_sl_idx   (lead_sl_idx),
      .lead_sl_data  (lead_sl_data),
      .trail_halt_req(trail_halt_req),
      .trail_halted  (trail_halted),
      .trail_sl_valid(trail_sl_valid),
      .trail_sl_idx  (trail_sl_idx),
      .trail_sl_data (trail_sl_data)
  );

  // Units that are not part of this bench
  mode_e mode;
  logic rollback_pulse;
  logic resync_req;
  logic retained_left;  // a retained side-effecting read is left
  logic [7:0] port_reads;
  logic lead_read;  // the lead presents a read in this cycle
  logic read_miss;  // that read misses its retained entry
  logic miss_read_q;  // registered as in the load replicator
  logic [SEQ_W-1:0] verified;
  logic [1:0] verify_valid;
  hlsc_rec_t [1:0] verify_rec;
  logic [TS_W-1:0] now;

  assign cfg_bus.cfg.mode       = mode;
  assign cfg_bus.cfg.mode_next  = mode;
  assign cfg_bus.cfg.latency    = LAT_W'(64);
  assign cfg_bus.cfg.wr_timeout = '0;
  assign cfg_bus.cfg.region     = '0;
  assign cfg_bus.cfg.threshold  = '0;
  assign cfg_bus.cfg.leak       = '0;
  assign fm_bus.rollback        = rollback_pulse;
  assign fm_bus.safe            = 1'b0;
  assign fm_bus.fault           = '0;
  assign fm_bus.ff_valid        = 1'b0;
  assign fm_bus.ff              = '0;
  assign fm_bus.bucket          = '0;
  assign fm_bus.ff_clear        = 1'b0;
  assign fm_bus.leak_restart    = '0;
  assign ctl_bus.resync_req     = resync_req;
  assign ctl_bus.port_stall     = 1'b0;
  assign ctl_bus.port_read_wait = 1'b0;
  assign ctl_bus.port_reads     = port_reads;
  assign ctl_bus.werr_line      = 1'b0;
  assign fence_bus.shim_full    = 1'b0;
  assign fence_bus.sb_full      = 1'b0;
  assign fence_bus.sb_empty     = 1'b1;
  assign fence_bus.sb_written   = 1'b1;
  assign rcv_bus.rp_miss_read   = miss_read_q;
  assign rcv_bus.rp_left_read   = retained_left;
  assign rcv_bus.fwd_open       = 1'b0;
  assign rcv_bus.fwd_write_open = 1'b0;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      shadow_bus.data[s] = (shadow_bus.idx[s] == SL_SEQ) ? XLEN'(verified + 1'b1) : '0;
    end
  end
  assign shadow_bus.next_seq = verified + 1'b1;
  assign shadow_bus.last_seq = verified;
  assign verify_bus.valid    = verify_valid;
  assign verify_bus.rec      = verify_rec;
  assign time_bus.now        = now;
  assign lead_rd.present     = lead_read;

  always_ff @(posedge clk) begin
    if (!rst_n) miss_read_q <= 1'b0;
    else miss_read_q <= read_miss;
  end

  // Accepted lead reads, counted as the lead port does
  always_ff @(posedge clk) begin
    if (!rst_n) port_reads <= '0;
    else if (rcv_bus.flush) port_reads <= 8'(lead_read);
    else port_reads <= port_reads + 8'(lead_read);
  end

  // CORE SCRIPTS
  // One record a cycle under the fence. A WFI sleeps until a line arrives that the core
  // enables, and a load waits for its read, presented in the cycle it is reached. The NMI
  // is taken at a boundary outside the NMI handler, which runs HANDLER records and an MRET.
  // With read_at_wfi set, a WFI that already sees its wake-up does not sleep, and the read
  // of a load right after it is presented in the WFI's own cycle.
  typedef struct {
    logic [SEQ_W-1:0] next_seq;
    bit               sleeping;
    bit               wake_enabled;
    bit               read_at_wfi;
    bit               read_open;
    int               read_wait;
    int               halt_age;
    bit               in_nmi;
    int               handler_left;
  } core_t;

  core_t lead;
  core_t trail;
  bit is_load[int];
  int read_latency[int];
  logic [SEQ_W-1:0] wfi_at;
  bit lead_stop;

  function automatic logic [XLEN-1:0] insn_of(logic [SEQ_W-1:0] n);
    if (n == wfi_at) return INSN_WFI;
    if (is_load.exists(int'(n))) return INSN_LOAD;
    return INSN_OTHER;
  endfunction

  function automatic void core_step(
      ref core_t c, input logic fence_en, input logic [SEQ_W-1:0] fence_seq,
      input logic [IRQ_W-1:0] irq, input logic nmi, input logic halt_req, input bit stop,
      output logic [1:0] valid, output logic [1:0][XLEN-1:0] insn,
      output logic [1:0][XLEN-1:0] pc, output logic [1:0] trap,
      output logic [1:0][XLEN-1:0] cause, output bit read_req);
    valid    = '0;
    insn     = '0;
    pc       = '0;
    trap     = '0;
    cause    = '0;
    read_req = 1'b0;
    if (halt_req) begin
      c.sleeping = 1'b0;
      return;
    end
    if (stop) return;
    if (c.sleeping) begin
      if ((c.wake_enabled && irq != '0) || nmi) c.sleeping = 1'b0;
      else return;
    end
    if (fence_en && !seq_at_or_before(c.next_seq, fence_seq)) return;

    // NMI and its handler
    if (!c.read_open && nmi && !c.in_nmi) begin
      valid[0]       = 1'b1;
      insn[0]        = INSN_OTHER;
      pc[0]          = {16'h0, c.next_seq};
      trap[0]        = 1'b1;
      cause[0]       = NMI_CAUSE;
      c.in_nmi       = 1'b1;
      c.handler_left = HANDLER;
      c.next_seq     = c.next_seq + 1'b1;
      return;
    end
    if (c.in_nmi) begin
      valid[0] = 1'b1;
      pc[0]    = {16'h0, c.next_seq};
      if (c.handler_left > 0) begin
        insn[0] = INSN_OTHER;
        c.handler_left--;
      end else begin
        insn[0]  = INSN_MRET;
        c.in_nmi = 1'b0;
      end
      c.next_seq = c.next_seq + 1'b1;
      return;
    end

    if (insn_of(c.next_seq) == INSN_LOAD) begin
      if (!c.read_open) begin
        c.read_open = 1'b1;
        c.read_wait = read_latency.exists(int'(c.next_seq)) ? read_latency[int'(c.next_seq)] : 2;
        read_req    = 1'b1;
        return;
      end
      if (c.read_wait > 0) begin
        c.read_wait--;
        return;
      end
      c.read_open = 1'b0;
    end
    valid[0] = 1'b1;
    insn[0]  = insn_of(c.next_seq);
    pc[0]    = {16'h0, c.next_seq};
    if (insn[0] == INSN_WFI) c.sleeping = 1'b1;
    c.next_seq = c.next_seq + 1'b1;

    if (insn[0] == INSN_WFI && c.read_at_wfi && ((c.wake_enabled && irq != '0) || nmi) &&
        insn_of(c.next_seq) == INSN_LOAD &&
        (!fence_en || seq_at_or_before(c.next_seq, fence_seq))) begin
      c.sleeping  = 1'b0;
      c.read_open = 1'b1;
      c.read_wait = read_latency.exists(int'(c.next_seq)) ? read_latency[int'(c.next_seq)] : 2;
      read_req    = 1'b1;
    end
  endfunction

  // BENCH STATE
  longint cycle;
  int errors;
  bit freeze;  // verification stops, so that a rollback returns to an older record
  logic [SEQ_W-1:0] lead_last;
  logic [SEQ_W-1:0] trail_last;
  bit halt_prev;
  logic [SEQ_W-1:0] halt_last;  // lead_last when the cores stopped for the last halt
  longint replay_start;
  longint replay_end_cycle;
  logic [SEQ_W-1:0] replay_end_last;
  int replay_faults;
  int resyncs;
  bit miss_armed;  // the next read of a replaying lead misses
  longint miss_cycle;
  logic [SEQ_W-1:0] miss_hold;  // the lead fence expected in the cycle of the miss
  longint lead_cycle[int];
  hlsc_rec_t lead_hist[int];  // what the verification reports for each lead record
  int lead_nmis;
  int trail_nmis;
  logic [SEQ_W-1:0] stall_after;  // a replaying lead stalls after retiring this record
  int stall_cycles;
  int stall_left;
  logic [SEQ_W-1:0] read_at;  // the load whose device reads are counted
  int device_sends;
  bit read_kept;  // its read was sent before the halt and is retained
  bit replay_seen;
  longint replay_fall;  // first cycle with STATUS.REPLAY low again
  longint read_cycle;  // cycle of the last read of read_at outside a replay
  logic halt_wake_seen;  // the last flush logged a wake event
  logic [SEQ_W-1:0] halt_wake_seq;

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_PRINTS) $error("cycle %0d: %s", cycle, text);
  endfunction

  // ONE CYCLE
  task automatic tick();
    logic [1:0]           valid;
    logic [1:0][XLEN-1:0] insn;
    logic [1:0][XLEN-1:0] pc;
    logic [1:0]           trap;
    logic [1:0][XLEN-1:0] cause;
    bit                   read_req;
    bit                   stop;
    @(negedge clk);
    cycle++;

    // Reports of the sequencer
    if (rcv_fault.valid && rcv_fault.info.src == FSRC_REPLAY) replay_faults++;
    if (rcv_bus.replay_end) begin
      replay_end_cycle = cycle;
      replay_end_last  = lead_last;
    end
    if (rcv_bus.replay && replay_start < 0) replay_start = cycle;
    if (replay_seen && !rcv_bus.replay && replay_fall < 0) replay_fall = cycle;
    replay_seen = rcv_bus.replay;
    if (ctl_bus.resync_ack) begin
      resync_req = 1'b0;
      resyncs++;
    end

    // Halt handshake and state load, alike for both cores
    if (lead_halt_req && !halt_prev) begin
      lead.halt_age  = 0;
      trail.halt_age = 0;
      if (read_at != '1 && device_sends > 0 && !rcv_bus.replay) begin
        read_kept     = 1'b1;
        retained_left = 1'b1;
      end
    end
    lead.halt_age++;
    trail.halt_age++;
    if (lead_halt_req && lead.halt_age == HALTED_AFTER + 1) halt_last = lead_last;
    lead_halted  = lead_halt_req && lead.halt_age > HALTED_AFTER;
    trail_halted = trail_halt_req && trail.halt_age > HALTED_AFTER;
    halt_prev    = lead_halt_req;
    for (int s = 0; s < 2; s++) begin
      if (lead_sl_valid[s] && lead_sl_idx[s] == SL_SEQ) begin
        lead.next_seq  = lead_sl_data[s][SEQ_W-1:0];
        trail.next_seq = trail_sl_data[s][SEQ_W-1:0];
        lead_last      = lead.next_seq - 1'b1;
        trail_last     = trail.next_seq - 1'b1;
        lead.read_open = 1'b0;
        // Every rollback of these cases returns to a point outside the NMI handler
        lead.in_nmi    = 1'b0;
        trail.in_nmi   = 1'b0;
      end
    end

    // Retirements under the fences of this cycle
    stop = lead_stop || stall_left > 0;
    if (stall_left > 0) stall_left--;
    core_step(lead, lead_fence_en, lead_fence_seq, lead_irq, lead_nmi, lead_halt_req, stop, valid,
              insn, pc, trap, cause, read_req);
    lead_valid = valid;
    lead_insn  = insn;
    lead_pc    = pc;
    lead_trap  = trap;
    lead_cause = cause;
    if (valid[0]) begin
      lead_last = pc[0][SEQ_W-1:0];
      lead_cycle[int'(lead_last)] = cycle;
      lead_hist[int'(lead_last)] = '0;
      lead_hist[int'(lead_last)].seq = lead_last;
      lead_hist[int'(lead_last)].kind = trap[0] ? KIND_TRAP : insn[0] == INSN_MRET ? KIND_MRET :
          KIND_OTHER;
      lead_hist[int'(lead_last)].trap_kind = trap[0] ? TRAP_NMI : TRAP_NONE;
      if (trap[0]) lead_nmis++;
      if (rcv_bus.replay && lead_last == stall_after) stall_left = stall_cycles;
    end
    lead_read = read_req;

    // A replayed read is answered from its retained entry, any other one reaches the device
    if (read_req && lead.next_seq == read_at) begin
      if (rcv_bus.replay && read_kept) begin
        read_kept     = 1'b0;
        retained_left = 1'b0;
      end else begin
        device_sends++;
        if (!rcv_bus.replay) begin
          irq_in[1]  = 1'b1;
          read_cycle = cycle;
        end
      end
    end

    // Wake event of the flush, as the log appends it
    if (rcv_bus.flush) begin
      halt_wake_seen = u_irq_sync.u_log.halt_wake;
      halt_wake_seq  = u_irq_sync.u_log.walk_wfi_seq;
    end

    // Line 1 rises after the lead is committed to its load, so no wake event may carry it
    if (read_at != '1 && rcv_bus.replay && lead_irq[1]) begin
      fail("line 1 was driven to the replaying lead");
    end
    if (read_at != '1 && trail_irq[1]) fail("line 1 was driven to the trailing core");

    // A missed read ends the replay, and the lead fence is open from the next cycle
    read_miss = 1'b0;
    if (miss_armed && read_req && rcv_bus.replay && !rcv_bus.replay_end) begin
      read_miss     = 1'b1;
      miss_armed    = 1'b0;
      miss_cycle    = cycle;
      retained_left = 1'b0;
      if (!lead_fence_en || lead_fence_seq != miss_hold) begin
        fail($sformatf("lead fence %0d/%0d in the cycle of the read, expected 1/%0d",
                       lead_fence_en, lead_fence_seq, miss_hold));
      end
    end
    if (miss_cycle >= 0 && cycle > miss_cycle && cycle <= miss_cycle + 4 && lead_fence_en) begin
      fail($sformatf("lead fence closed %0d cycles after the missed read", cycle - miss_cycle));
    end

    core_step(trail, trail_fence_en, trail_fence_seq, trail_irq, trail_nmi, trail_halt_req, 1'b0,
              valid, insn, pc, trap, cause, read_req);
    trail_valid = valid;
    trail_insn  = insn;
    trail_pc    = pc;
    trail_trap  = trap;
    trail_cause = cause;
    if (valid[0]) trail_last = pc[0][SEQ_W-1:0];
    if (trap[0]) trail_nmis++;

    // Verification follows the trailing core some records behind, unless frozen, and
    // catches up in a resync drain
    verify_valid = '0;
    verify_rec   = '0;
    if (!freeze && !lead_halt_req && (seq_before(
            verified + SEQ_W'(12), trail_last
        ) || (rcv_bus.drain && seq_before(
            verified, trail_last
        )))) begin
      verified        = verified + 1'b1;
      verify_valid[0] = 1'b1;
      if (lead_hist.exists(int'(verified))) verify_rec[0] = lead_hist[int'(verified)];
      verify_rec[0].seq = verified;
    end
    now = now + 1'b1;
    rollback_pulse = 1'b0;
  endtask

  task automatic run(int count);
    repeat (count) tick();
  endtask

  task automatic wait_for_replay_end(int limit);
    int guard;
    guard = 0;
    while (replay_end_cycle < 0 && guard < limit) begin
      tick();
      guard++;
    end
  endtask

  // A resync while loads have retired, so that the read counts must agree at its flush
  task automatic resync();
    int guard;
    int started;
    started    = resyncs;
    resync_req = 1'b1;
    guard      = 0;
    while (resyncs == started && guard < 500) begin
      tick();
      guard++;
    end
    if (resyncs == started) fail("the resync did not complete");
    while (lead_halt_req) tick();
    run(4);
  endtask

  task automatic rollback();
    int guard;
    freeze           = 1'b1;
    replay_start     = -1;
    replay_end_cycle = -1;
    rollback_pulse   = 1'b1;
    guard            = 0;
    while (replay_start < 0 && guard < 200) begin
      tick();
      guard++;
    end
    if (replay_start < 0) fail("the rollback did not reach its replay");
  endtask

  // CASES
  // far: a wrong-path side-effecting read stays retained, and the lead never reads again.
  // The replay must end with a replay fault when the lead retires record E + 64.
  task automatic case_far(bit detect);
    logic [SEQ_W-1:0] end_seq;
    run(120);
    rollback();
    end_seq       = halt_last;
    retained_left = 1'b1;
    if (detect) begin
      tick();
      mode = MODE_DETECT;
    end
    wait_for_replay_end(2000);
    retained_left = 1'b0;
    if (replay_end_cycle < 0) begin
      fail("the replay did not end while a retained read was left");
    end else begin
      if (seq_before(replay_end_last, end_seq + SEQ_W'(BOUND))) begin
        fail($sformatf(
             "the replay ended at record %0d, before E + %0d = %0d",
             replay_end_last,
             BOUND,
             end_seq + SEQ_W'(BOUND)
             ));
      end
      if (seq_before(end_seq + SEQ_W'(BOUND + 4), replay_end_last)) begin
        fail($sformatf(
             "the replay ended at record %0d, E + %0d is %0d",
             replay_end_last,
             BOUND,
             end_seq + SEQ_W'(BOUND)
             ));
      end
    end
    run(4);
    if (replay_faults != 1) fail($sformatf("%0d replay faults, expected 1", replay_faults));
    $display("E %0d, replay ended at record %0d", end_seq, replay_end_last);
  endtask

  // asleep: the lead slept at a WFI and woke on line 0. After a rollback its mie no longer
  // enables the line, so it sleeps at the logged wake event. The replay must end with a
  // replay fault 64 cycles after the line is delivered. A resync and loads before the
  // rollback check that the read counts restart at both flushes. With slow set, the lead
  // wakes and its next record is a load that waits 100 cycles for its read, which must not
  // end the replay.
  // Line 0 up until the trailing core passes the WFI at base
  task automatic wake_trailing(input logic [SEQ_W-1:0] base);
    int guard;
    irq_in[0] = 1'b1;
    guard = 0;
    while (!seq_before(
        base, trail_last
    ) && guard < 200) begin
      tick();
      guard++;
    end
    irq_in[0] = 1'b0;
    if (!seq_before(base, trail_last))
      fail("the wake event was not delivered to the trailing core");
  endtask

  task automatic case_asleep(bit detect, bit slow);
    longint delivered;
    logic [SEQ_W-1:0] base;
    int guard;
    for (int n = 10; n < 200; n += 9) is_load[n] = 1'b1;
    run(60);
    resync();
    run(30);

    // WFI with line 0 presented, then the wake
    base   = lead_last + SEQ_W'(6);
    wfi_at = base;
    is_load.delete(int'(base));
    is_load.delete(int'(base + 1'b1));
    if (slow) begin
      is_load[int'(base+1'b1)] = 1'b1;
      read_latency[int'(base+1'b1)] = 2;
    end
    wake_trailing(base);
    run(8);

    // Rollback to before the WFI
    if (!seq_before(verified, base)) fail("the WFI was verified before the rollback");
    lead.wake_enabled = slow;
    if (slow) read_latency[int'(base+1'b1)] = 100;
    rollback();
    if (detect) begin
      tick();
      mode = MODE_DETECT;
    end
    guard = 0;
    delivered = -1;
    while (replay_end_cycle < 0 && guard < 1000) begin
      tick();
      if (delivered < 0 && lead_irq[0]) delivered = cycle;
      guard++;
    end
    if (delivered < 0) fail("the logged wake was not delivered to the replaying lead");
    if (replay_end_cycle < 0) begin
      fail("the replay did not end");
    end else if (slow) begin
      if (replay_faults != 0) fail("a lead waiting for its read ended the replay with a fault");
      if (seq_before(replay_end_last, halt_last)) fail("the replay ended before E");
    end else begin
      run(4);
      if (replay_faults != 1) fail($sformatf("%0d replay faults, expected 1", replay_faults));
      if (replay_end_cycle < delivered + BOUND || replay_end_cycle > delivered + BOUND + 6) begin
        fail($sformatf(
             "the replay ended %0d cycles after the delivery, bound %0d",
             replay_end_cycle - delivered,
             BOUND
             ));
      end
    end
    $display("wake at %0d, delivered in cycle %0d, replay ended in cycle %0d with %0d faults",
             base, delivered, replay_end_cycle, replay_faults);

    // The lead runs again once the lines are back
    lead.wake_enabled = 1'b1;
    irq_in[0]         = 1'b1;
    run(20);
    irq_in[0] = 1'b0;
    run(40);
    if (!seq_before(base + SEQ_W'(8), lead_last)) fail("the lead did not run after the replay");
  endtask

  // read_miss: the lead slept at a WFI and woke on line 0, and the load two records before
  // the WFI made a side-effecting read that is retained. In the replay that read misses its
  // entry while the wake event still waits for the lead. The replay must end with a replay
  // fault, and the lead fence must be open from the cycle after the read.
  task automatic case_read_miss();
    logic [SEQ_W-1:0] base;
    run(60);

    // WFI with line 0 presented, then the wake
    base = lead_last + SEQ_W'(6);
    wfi_at = base;
    is_load[int'(base-SEQ_W'(2))] = 1'b1;
    wake_trailing(base);
    run(2);

    // Rollback to before the load, whose read then misses
    if (!seq_before(verified, base - SEQ_W'(2))) fail("the load was verified before the rollback");
    miss_hold     = base;
    miss_armed    = 1'b1;
    retained_left = 1'b1;
    rollback();
    wait_for_replay_end(200);
    if (miss_cycle < 0) fail("the replaying lead presented no read");
    if (replay_end_cycle < 0) fail("the replay did not end");
    run(4);
    if (replay_faults != 1) fail($sformatf("%0d replay faults, expected 1", replay_faults));
    $display("wake at %0d, read missed in cycle %0d, replay ended in cycle %0d with %0d faults",
             base, miss_cycle, replay_end_cycle, replay_faults);

    // The lead runs on once the line is back
    irq_in[0] = 1'b1;
    run(20);
    irq_in[0] = 1'b0;
    run(20);
    if (!seq_before(base + SEQ_W'(8), lead_last)) fail("the lead did not run after the replay");
  endtask

  // nmi_idle: the lead takes an NMI (event at S), and a rollback returns to a point before
  // S. The replaying lead retires S and then stalls for a number of cycles at step 2 of the
  // event, swept across the replay progress bound, so that its NMI trap comes before, in or
  // after the cycle in which the bound ends the replay. Each round must give exactly one
  // NMI trap to each core after the rollback, and leave no NMI pending.
  task automatic case_nmi_idle();
    logic [SEQ_W-1:0] event_at;
    int               lead_before;
    int               trail_before;
    int               guard;
    run(40);
    for (int stall = BOUND - 8; stall <= BOUND + 6; stall++) begin
      // NMI taken with verification stopped, so that the rollback returns before it
      freeze      = 1'b1;
      lead_before = lead_nmis;
      run(3);
      nmi_in = 1'b1;
      run(3);
      nmi_in = 1'b0;
      guard  = 0;
      while (lead_nmis == lead_before && guard < 50) begin
        tick();
        guard++;
      end
      if (lead_nmis == lead_before) begin
        fail("the lead did not take the NMI");
        return;
      end
      event_at = lead_last - 1'b1;
      guard    = 0;
      while (!seq_before(event_at + SEQ_W'(HANDLER + 2), trail_last) && guard < 200) begin
        tick();
        guard++;
      end

      // Replay with the lead held after S
      lead_before  = lead_nmis;
      trail_before = trail_nmis;
      stall_after  = event_at;
      stall_cycles = stall;
      rollback();
      wait_for_replay_end(400);
      stall_after = '1;
      run(150);
      if (lead_nmis - lead_before != 1 || trail_nmis - trail_before != 1) begin
        fail($sformatf(
             "stall %0d: %0d NMI traps of the lead and %0d of the trailing core, expected 1 each",
             stall,
             lead_nmis - lead_before,
             trail_nmis - trail_before
             ));
      end
      if (lead_nmi || u_irq_sync.nmi_count_q != '0) begin
        fail($sformatf("stall %0d: an NMI is still pending", stall));
      end
      $display("stall %0d: event at %0d, replay ended in cycle %0d at record %0d, %0d faults",
               stall, event_at, replay_end_cycle, replay_end_last, replay_faults);

      // A resync empties the log for the next round
      freeze = 1'b0;
      resync();
    end
  endtask

  // A WFI some records ahead of the lead, followed by a side-effecting load that the device
  // answers after the given latency
  task automatic arm_wfi_load(input int unsigned ahead, input int latency,
                              output logic [SEQ_W-1:0] base);
    freeze = 1'b1;
    base   = lead_last + SEQ_W'(ahead);
    wfi_at = base;
    is_load.delete(int'(base));
    is_load[int'(base+1'b1)] = 1'b1;
    read_latency[int'(base+1'b1)] = latency;
    read_at      = base + 1'b1;
    device_sends = 0;
    read_kept    = 1'b0;
  endtask

  // halt_wake: the lead sleeps at a WFI, line 0 rises and stays high, and the record after
  // the WFI is a side-effecting load. A rollback is started a swept number of cycles after
  // the line rises, so that the halt finds the lead asleep, woken with its read sent, or
  // past the load. Line 1 rises once the read is presented. Each round must end its replay
  // without a replay fault, send the read to the device exactly once, bring both cores past
  // the load, and never drive line 1 to a core through an event. STATUS.REPLAY must fall 3
  // cycles after WFI E when the lead slept there at the halt, and 4 cycles after record
  // E + 1 when the flush logged the wake event at E.
  task automatic case_halt_wake();
    logic [SEQ_W-1:0] base;
    int               faults_before;
    int               guard;
    bit               woken;
    longint           from;
    run(40);
    for (int offset = 0; offset <= 10; offset++) begin
      arm_wfi_load(6, 3, base);
      guard        = 0;
      while (!(lead_last == base && lead.sleeping) && guard < 100) begin
        tick();
        guard++;
      end
      if (lead_last != base) begin
        fail($sformatf("offset %0d: the lead did not reach its WFI", offset));
        return;
      end
      run(4);

      // Line 0 up, then the rollback
      faults_before = replay_faults;
      irq_in[0]     = 1'b1;
      run(offset);
      replay_fall = -1;
      rollback();
      woken = device_sends != 0;
      wait_for_replay_end(400);
      guard = 0;
      while (!(seq_before(read_at, lead_last) && seq_before(read_at, trail_last)) &&
             guard < 200) begin
        tick();
        guard++;
      end
      irq_in[0] = 1'b0;
      irq_in[1] = 1'b0;
      if (replay_end_cycle < 0) fail($sformatf("offset %0d: the replay did not end", offset));
      if (halt_last == base) begin
        from = woken ? lead_cycle[int'(read_at)] + 4 : lead_cycle[int'(base)] + 3;
        if (replay_fall != from) begin
          fail($sformatf("offset %0d: STATUS.REPLAY fell in cycle %0d, expected %0d", offset,
                         replay_fall, from));
        end
      end
      if (replay_faults != faults_before) begin
        fail($sformatf("offset %0d: %0d replay faults, expected none", offset,
                       replay_faults - faults_before));
      end
      if (!seq_before(read_at, lead_last)) begin
        fail($sformatf("offset %0d: the lead did not retire the load %0d", offset, read_at));
      end
      if (!seq_before(read_at, trail_last)) begin
        fail($sformatf("offset %0d: the trailing core did not retire the load %0d", offset,
                       read_at));
      end
      if (device_sends != 1) begin
        fail($sformatf("offset %0d: the device saw the read %0d times", offset, device_sends));
      end
      $display("offset %0d: WFI %0d, E %0d, replay ended in cycle %0d, %0d device reads",
               offset, base, halt_last, replay_end_cycle, device_sends);

      // A resync empties the log for the next round
      read_at = '1;
      freeze  = 1'b0;
      resync();
    end
  endtask

  // halt_wake_at_wfi: line 0 is already high when the lead reaches its WFI, so the lead
  // does not sleep and presents the read of the side-effecting load after the WFI in the
  // WFI's own cycle. The rollback comes before the load retires. The flush must log the wake
  // event at the WFI, and the replay must end without a replay fault 4 cycles after record
  // E + 1, whose read is answered from its retained entry, so the device sees it once.
  task automatic case_halt_wake_at_wfi();
    logic [SEQ_W-1:0] base;
    int               guard;
    run(40);
    arm_wfi_load(8, 30, base);
    read_cycle       = -1;
    lead.read_at_wfi = 1'b1;
    irq_in[0]        = 1'b1;
    guard            = 0;
    while (lead_last != base && guard < 100) begin
      tick();
      guard++;
    end
    if (lead_last != base || read_cycle < 0 || read_cycle != lead_cycle[int'(base)]) begin
      fail("the lead did not present its read in the cycle of its WFI");
      return;
    end

    // Rollback while the read is open
    run(2);
    replay_fall = -1;
    rollback();
    if (halt_last != base) begin
      fail($sformatf("the lead halted at %0d, not at WFI %0d", halt_last, base));
    end
    if (!halt_wake_seen || halt_wake_seq != base) fail("the flush logged no wake event at the WFI");
    wait_for_replay_end(400);
    guard = 0;
    while (!(seq_before(read_at, lead_last) && seq_before(read_at, trail_last)) &&
           guard < 200) begin
      tick();
      guard++;
    end
    irq_in[0] = 1'b0;
    irq_in[1] = 1'b0;
    if (replay_end_cycle < 0) begin
      fail("the replay did not end");
    end else if (replay_fall != lead_cycle[int'(read_at)] + 4) begin
      fail($sformatf("STATUS.REPLAY fell in cycle %0d, expected %0d", replay_fall,
                     lead_cycle[int'(read_at)] + 4));
    end
    if (replay_faults != 0) fail($sformatf("%0d replay faults, expected none", replay_faults));
    if (!seq_before(read_at, lead_last)) fail("the lead did not retire the load");
    if (!seq_before(read_at, trail_last)) fail("the trailing core did not retire the load");
    if (device_sends != 1) fail($sformatf("the device saw the read %0d times", device_sends));
    $display("WFI %0d, read in cycle %0d, replay ended in cycle %0d, %0d device reads", base,
             read_cycle, replay_end_cycle, device_sends);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("case=%s", scenario)) scenario = "far";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors           = 0;
    cycle            = 0;
    mode             = MODE_ROLLBACK;
    rollback_pulse   = 1'b0;
    resync_req       = 1'b0;
    retained_left    = 1'b0;
    lead_read        = 1'b0;
    read_miss        = 1'b0;
    miss_armed       = 1'b0;
    miss_cycle       = -1;
    miss_hold        = '0;
    verified         = '1;
    now              = '0;
    irq_in           = '0;
    nmi_in           = 1'b0;
    lead_nmis        = 0;
    trail_nmis       = 0;
    stall_after      = '1;
    stall_cycles     = 0;
    stall_left       = 0;
    read_at          = '1;
    device_sends     = 0;
    read_kept        = 1'b0;
    replay_seen      = 1'b0;
    replay_fall      = -1;
    read_cycle       = -1;
    halt_wake_seen   = 1'b0;
    halt_wake_seq    = '0;
    verify_valid     = '0;
    verify_rec       = '0;
    lead             = '{next_seq: '0, wake_enabled: 1'b1, in_nmi: 1'b0, default: 0};
    trail            = '{next_seq: '0, wake_enabled: 1'b1, in_nmi: 1'b0, default: 0};
    wfi_at           = '1;
    lead_stop        = 1'b0;
    freeze           = 1'b0;
    lead_last        = '1;
    trail_last       = '1;
    halt_prev        = 1'b0;
    halt_last        = '1;
    replay_start     = -1;
    replay_end_cycle = -1;
    replay_end_last  = '0;
    replay_faults    = 0;
    resyncs          = 0;
    lead_valid       = '0;
    lead_insn        = '0;
    lead_pc          = '0;
    lead_trap        = '0;
    lead_cause       = '0;
    trail_valid      = '0;
    trail_insn       = '0;
    trail_pc         = '0;
    trail_trap       = '0;
    trail_cause      = '0;
    lead_halted      = 1'b0;
    trail_halted     = 1'b0;
    rst_n            = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "far": case_far(1'b0);
      "far_detect": case_far(1'b1);
      "asleep": case_asleep(1'b0, 1'b0);
      "asleep_detect": case_asleep(1'b1, 1'b0);
      "slow_read": case_asleep(1'b0, 1'b1);
      "read_miss": case_read_miss();
      "nmi_idle": case_nmi_idle();
      "halt_wake": case_halt_wake();
      "halt_wake_at_wfi": case_halt_wake_at_wfi();
      default: $fatal(1, "unknown case %s", scenario);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
