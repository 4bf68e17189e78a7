// Store buffer unit testbench, checked against a byte-level behavioural model.
module tb_store_buf;
  import hlsc_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned MARGIN = 8;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned NUM_WORDS = 6;
  localparam logic [ADDR_W-1:2] WORDS[NUM_WORDS] = '{
      30'h0400_0000,
      30'h0400_0001,
      30'h0400_0002,
      30'h0400_0003,
      30'h0800_0010,
      30'h0800_0011
  };

  typedef enum int {
    HELD,
    VERIFIED,
    SENT
  } state_e;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   data;
    logic [3:0]        strb;
    logic              bad;
    logic              se;
    state_e            state;
    int unsigned       verified_at;
    int unsigned       serial;
  } store_t;

  typedef struct {
    int unsigned     due;
    logic [3:0]      mask;
    logic [XLEN-1:0] data;
  } merge_exp_t;

  typedef struct {
    int unsigned due;
    int unsigned serial;
    logic [1:0]  resp;
  } bus_rsp_t;

  // CLOCK AND INTERFACES
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  hlsc_cfg_if cfg_bus ();
  hlsc_rcv_if rcv_bus ();
  hlsc_rec_if lead_rec ();
  hlsc_sbw_if sbw_bus ();
  hlsc_merge_if merge_bus ();
  hlsc_wchk_if wchk_bus ();
  hlsc_wr_if wr_bus ();
  hlsc_werr_if werr_bus ();
  hlsc_fence_if fence_bus ();

  hlsc_store_buf dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .rcv     (rcv_bus),
      .lead_rec(lead_rec),
      .sbw     (sbw_bus),
      .merge   (merge_bus),
      .wchk    (wchk_bus),
      .wr      (wr_bus),
      .werr    (werr_bus),
      .fence   (fence_bus)
  );

  // MODEL STATE
  store_t model[$];
  merge_exp_t merge_exp[$];
  bus_rsp_t bus_rsp[$];
  int pend;  // store records minus captured writes, as the unit counts them
  int owed;  // store records whose write the testbench has not yet created
  int want;  // stores the compare emulator wants verified
  int unsigned cyc;
  int unsigned serial;
  int unsigned last_due;
  int unsigned errors;
  logic werr_exp;
  logic [ADDR_W-1:0] werr_exp_addr;
  logic [1:0] werr_exp_resp;
  logic write_pending;
  mode_e mode;  // applied at the start of the next cycle

  // STATISTICS
  int unsigned n_capture;
  int unsigned n_release;
  int unsigned n_error_rsp;
  int unsigned n_merge_hit;
  int unsigned n_flush;
  int unsigned n_flush_verified;
  int unsigned n_full;
  int unsigned n_late_take;
  int unsigned n_take2;
  int unsigned n_guard;
  int unsigned n_drop;
  int unsigned dropped_at;  // the store after a dropped one is offered two cycles later
  int fault_in;  // cycles until the flush of a lead-bus fault

  // KNOBS, IN PERCENT
  int unsigned p_write;
  int unsigned p_rec;
  int unsigned p_take;
  int unsigned p_req_ready;
  int unsigned p_err;
  int unsigned p_merge;
  int unsigned p_merge_rsp;  // merge aimed at the store answered in the same cycle
  int unsigned p_flush;
  int unsigned max_delay;
  logic takes_on;
  logic force_takes;

  function automatic logic chance(input int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endfunction

  function automatic int held_count();
    int n = 0;
    foreach (model[i]) if (model[i].state == HELD) n++;
    return n;
  endfunction

  function automatic int held_index(input int k);
    int n = 0;
    foreach (model[i]) begin
      if (model[i].state == HELD) begin
        if (n == k) return i;
        n++;
      end
    end
    return -1;
  endfunction

  function automatic int oldest_verified();
    foreach (model[i]) if (model[i].state == VERIFIED) return i;
    return -1;
  endfunction

  function automatic int oldest_sent();
    foreach (model[i]) if (model[i].state == SENT) return i;
    return -1;
  endfunction

  function automatic logic [2:0] size_of(input logic [3:0] strb);
    if (strb == 4'b1111) return 3'd2;
    if (strb == 4'b0011 || strb == 4'b1100) return 3'd1;
    if ($countones(strb) == 1) return 3'd0;
    return 3'd2;
  endfunction

  // A legal lead write of one, two or four bytes, or now and then a malformed one
  function automatic store_t new_store();
    store_t s;
    int unsigned size;
    int unsigned offset;
    s.data = $urandom();
    s.se   = chance(20);
    s.bad  = 1'b0;
    if (chance(90)) s.addr = {WORDS[$urandom_range(NUM_WORDS-1, 0)], 2'b00};
    else s.addr = {30'($urandom()), 2'b00};
    size   = $urandom_range(2, 0);
    offset = 0;
    if (size == 0) begin
      offset = $urandom_range(3, 0);
      s.strb = 4'b0001 << offset;
    end else if (size == 1) begin
      offset = 2 * $urandom_range(1, 0);
      s.strb = 4'b0011 << offset;
    end else begin
      s.strb = 4'b1111;
    end
    s.addr[1:0] = offset[1:0];
    if (chance(3)) begin
      s.bad  = 1'b1;
      s.strb = 4'($urandom_range(15, 0));
    end
    s.state = HELD;
    s.verified_at = 0;
    s.serial = serial++;
    return s;
  endfunction

  // Youngest value of each byte over the model, plus a write captured in the same cycle
  function automatic merge_exp_t merge_expect(input logic [ADDR_W-1:2] word, input logic use_new,
                                              input store_t incoming, input int answered,
                                              output logic from_answered);
    merge_exp_t e;
    e.mask = '0;
    e.data = '0;
    from_answered = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (use_new && !incoming.bad && incoming.addr[ADDR_W-1:2] == word && incoming.strb[l]) begin
        e.mask[l] = 1'b1;
        e.data[8*l+:8] = incoming.data[8*l+:8];
        continue;
      end
      for (int i = model.size() - 1; i >= 0; i--) begin
        if (!model[i].bad && model[i].addr[ADDR_W-1:2] == word && model[i].strb[l]) begin
          e.mask[l] = 1'b1;
          e.data[8*l+:8] = model[i].data[8*l+:8];
          if (i == answered) from_answered = 1'b1;
          break;
        end
      end
    end
    return e;
  endfunction

  // RESET
  // The first cycle after the reset is run at once, so a write can wait in it.
  task automatic apply_reset(input int unsigned cycles, input logic first_write);
    @(negedge clk);
    rst_n = 1'b0;
    model.delete();
    merge_exp.delete();
    bus_rsp.delete();
    pend = 0;
    owed = 0;
    want = 0;
    fault_in = 0;
    dropped_at = 0;
    last_due = 0;
    werr_exp = 1'b0;
    write_pending = 1'b0;
    sbw_bus.valid = 1'b0;
    merge_bus.req = 1'b0;
    wchk_bus.take = '0;
    wr_bus.rsp_valid = 1'b0;
    wr_bus.req_ready = 1'b0;
    rcv_bus.flush = 1'b0;
    lead_rec.valid = '0;
    for (int n = 0; n < int'(cycles); n++) begin
      @(negedge clk);
      cyc++;
      if (sbw_bus.ready || wchk_bus.room) fail("ready during reset");
      if (wr_bus.req_valid || wchk_bus.valid != '0 || werr_bus.valid || merge_bus.rsp_valid)
        fail("valid during reset");
    end
    rst_n = 1'b1;
    #1;
    if (first_write) begin
      owed = 1;
      p_write = 100;
    end
    cycle_body();
  endtask

  // OUTPUT CHECKS, ON THE STATE AT THE START OF THE CYCLE
  task automatic check_outputs();
    int h;
    int v;
    logic any_se;
    logic exp_ready;
    int unsigned free_slots;
    logic exp_full;

    exp_ready = (model.size() < SB_DEPTH);
    if (sbw_bus.ready !== exp_ready)
      fail($sformatf("sbw.ready %b, expected %b", sbw_bus.ready, exp_ready));
    if (wchk_bus.room !== exp_ready) fail("wchk.room differs from the free space");
    if (model.size() == SB_DEPTH) n_full++;

    h = held_count();
    for (int j = 0; j < 2; j++) begin
      if (wchk_bus.valid[j] !== (h > j)) begin
        fail($sformatf("wchk.valid[%0d] %b with %0d held", j, wchk_bus.valid[j], h));
      end else if (h > j) begin
        store_t s;
        s = model[held_index(j)];
        if (wchk_bus.ent[j].addr !== s.addr || wchk_bus.ent[j].data !== s.data ||
            wchk_bus.ent[j].strb !== s.strb || wchk_bus.ent[j].bad !== s.bad)
          fail($sformatf("wchk.ent[%0d] is not held store %0d", j, s.serial));
      end
    end

    any_se = 1'b0;
    foreach (model[i]) any_se |= model[i].se;
    if (merge_bus.se_busy !== any_se)
      fail($sformatf("se_busy %b, expected %b", merge_bus.se_busy, any_se));
    if (fence_bus.sb_empty !== (model.size() == 0)) fail("sb_empty wrong");
    if (fence_bus.sb_written !== (pend == 0)) fail($sformatf("sb_written with %0d pending", pend));
    free_slots = SB_DEPTH - model.size();
    exp_full   = (int'(free_slots) < pend + int'(MARGIN));
    if (fence_bus.sb_full !== exp_full)
      fail($sformatf("sb_full %b with %0d free, %0d pending", fence_bus.sb_full, free_slots, pend));

    if (werr_bus.valid !== werr_exp) begin
      fail($sformatf("werr.valid %b, expected %b", werr_bus.valid, werr_exp));
    end else if (werr_exp && (werr_bus.addr !== werr_exp_addr || werr_bus.resp !== werr_exp_resp)) begin
      fail("werr address or response wrong");
    end

    if (merge_exp.size() != 0 && merge_exp[0].due == cyc) begin
      merge_exp_t e;
      e = merge_exp.pop_front();
      if (!merge_bus.rsp_valid) fail("merge response missing");
      else if (merge_bus.rsp_mask !== e.mask || merge_bus.rsp_data !== e.data)
        fail($sformatf(
             "merge mask %h data %h, expected %h %h",
             merge_bus.rsp_mask,
             merge_bus.rsp_data,
             e.mask,
             e.data
             ));
      if (e.mask != '0) n_merge_hit++;
    end else if (merge_bus.rsp_valid) begin
      fail("merge response without a request");
    end

    v = oldest_verified();
    if (wr_bus.req_valid) begin
      if (v < 0) begin
        fail("write released with no verified store waiting");
      end else if (model[v].bad) begin
        fail($sformatf("illegal store %0d released", model[v].serial));
      end else begin
        store_t s;
        logic [AXI_DATA_W-1:0] exp_data;
        logic [AXI_STRB_W-1:0] exp_strb;
        s = model[v];
        exp_data = s.addr[2] ? {s.data, 32'h0} : {32'h0, s.data};
        exp_strb = s.addr[2] ? {s.strb, 4'h0} : {4'h0, s.strb};
        if (wr_bus.req_addr !== s.addr || wr_bus.req_data !== exp_data ||
            wr_bus.req_strb !== exp_strb || wr_bus.req_size !== size_of(
                s.strb
            ))
          fail($sformatf(
               "release is not store %0d (addr %h, expected %h)", s.serial, wr_bus.req_addr, s.addr
               ));
      end
    end else if (v >= 0 && !model[v].bad && cyc >= model[v].verified_at + 2 &&
                 cyc >= dropped_at + 2) begin
      fail($sformatf("verified store %0d not offered for release", model[v].serial));
    end
  endtask

  // ONE CYCLE: CHECK, DRIVE, THEN ADVANCE THE MODEL
  store_t incoming;

  task automatic step();
    @(negedge clk);
    cycle_body();
  endtask

  task automatic cycle_body();
    int h;
    int v;
    int good;
    logic drop_now;
    int n_take;
    int rec_stores;
    logic capture;
    logic keep;
    logic split;
    logic flush;
    logic issue;
    logic [ADDR_W-1:2] merge_word;

    cyc++;
    check_outputs();

    // an illegal verified store leaves once nothing older waits for a response
    v = oldest_verified();
    drop_now = v >= 0 && model[v].bad && model[v].verified_at < cyc && oldest_sent() < 0 &&
        !wr_bus.req_valid;
    cfg_bus.cfg.mode = mode;
    split = (mode == MODE_SPLIT);

    // lead records
    rec_stores = 0;
    lead_rec.valid = '0;
    for (int s = 0; s < 2; s++) begin
      if ((s == 0 || lead_rec.valid[0]) && chance(p_rec) && owed < 6) begin
        lead_rec.valid[s] = 1'b1;
        lead_rec.rec[s] = '0;
        lead_rec.rec[s].kind = chance(70) ? KIND_STORE : KIND_OTHER;
        lead_rec.rec[s].seq = 16'($urandom());
        if (lead_rec.rec[s].kind == KIND_STORE) rec_stores++;
      end
    end

    // lead write
    if (!write_pending && (owed > 0 || (owed > -2 && chance(5))) && chance(p_write)) begin
      incoming = new_store();
      write_pending = 1'b1;
      owed--;
    end
    sbw_bus.valid = write_pending;
    sbw_bus.wr.addr = incoming.addr;
    sbw_bus.wr.data = incoming.data;
    sbw_bus.wr.strb = incoming.strb;
    sbw_bus.wr.bad = incoming.bad;
    sbw_bus.se = incoming.se;
    capture = write_pending && sbw_bus.ready;

    // compare emulator
    // An illegal write is never verified: it is a lead-bus fault, and a rollback follows.
    h = held_count();
    good = 0;
    while (good < 2 && good < h && !model[held_index(good)].bad) good++;
    if (!split && good < 2 && good < h && fault_in == 0) fault_in = $urandom_range(6, 1);
    n_take = 0;
    if (takes_on && !split && chance(p_take)) begin
      n_take = force_takes ? 2 : want;
      if (n_take > 2) n_take = 2;
      if (n_take > good) n_take = good;
      if (n_take > $urandom_range(2, 1)) n_take = 1;
    end
    if (want > h && n_take == h && h > 0) n_late_take++;
    if (n_take == 2) n_take2++;
    wchk_bus.take = (n_take == 2) ? 2'b11 : (n_take == 1) ? 2'b01 : 2'b00;

    // interconnect
    wr_bus.req_ready = chance(p_req_ready);
    issue = wr_bus.req_valid && wr_bus.req_ready;
    wr_bus.rsp_valid = 1'b0;
    if (bus_rsp.size() != 0 && bus_rsp[0].due <= cyc) begin
      wr_bus.rsp_valid = 1'b1;
      wr_bus.rsp_resp  = bus_rsp[0].resp;
    end

    // merge request
    merge_bus.req = chance(p_merge);
    merge_word = chance(90) ? WORDS[$urandom_range(NUM_WORDS-1, 0)] : 30'($urandom());
    if (wr_bus.rsp_valid && oldest_sent() >= 0 && chance(p_merge_rsp)) begin
      merge_bus.req = 1'b1;
      merge_word = model[oldest_sent()].addr[ADDR_W-1:2];
    end
    merge_bus.addr = merge_word;

    // flush, at random or after a lead-bus fault
    flush = chance(p_flush) || (fault_in == 1);
    if (fault_in != 0) fault_in--;
    rcv_bus.flush = flush;
    keep = capture && !(flush && !split);

    // MODEL UPDATE
    if (merge_bus.req) begin
      merge_exp_t e;
      logic from_answered;
      e = merge_expect(merge_word, keep, incoming, wr_bus.rsp_valid ? oldest_sent() : -1,
                       from_answered);
      // the freed slot can be written again before the lookup reads it
      if (from_answered && model.size() == SB_DEPTH && write_pending && !capture) n_guard++;
      e.due = cyc + MERGE_LAT;
      merge_exp.push_back(e);
    end

    werr_exp = 1'b0;
    if (wr_bus.rsp_valid) begin
      int o;
      bus_rsp_t r;
      r = bus_rsp.pop_front();
      o = oldest_sent();
      if (o < 0 || model[o].serial != r.serial) begin
        fail("response does not match the oldest released store");
      end else begin
        if (r.resp[1]) begin
          werr_exp = 1'b1;
          werr_exp_addr = model[o].addr;
          werr_exp_resp = r.resp;
          n_error_rsp++;
        end
        model.delete(o);
      end
    end

    if (issue) begin
      int v;
      bus_rsp_t r;
      v = oldest_verified();
      if (v >= 0) begin
        model[v].state = SENT;
        r.serial = model[v].serial;
        r.due = cyc + 1 + $urandom_range(max_delay, 0);
        if (r.due <= last_due) r.due = last_due + 1;
        last_due = r.due;
        r.resp   = 2'b00;
        if (chance(p_err)) r.resp = chance(50) ? 2'b10 : 2'b11;
        bus_rsp.push_back(r);
        n_release++;
      end
    end

    if (drop_now) begin
      model.delete(oldest_verified());
      dropped_at = cyc;
      n_drop++;
    end

    for (int k = 0; k < n_take; k++) begin
      int i;
      i = held_index(0);
      model[i].state = VERIFIED;
      model[i].verified_at = cyc;
    end
    want -= n_take;

    if (capture) begin
      write_pending = 1'b0;
      n_capture++;
      if (keep) begin
        store_t s;
        s = incoming;
        s.state = split ? VERIFIED : HELD;
        s.verified_at = cyc;
        model.push_back(s);
      end
    end

    if (split) begin
      foreach (model[i]) begin
        if (model[i].state == HELD) begin
          model[i].state = VERIFIED;
          model[i].verified_at = cyc;
        end
      end
    end

    if (flush) begin
      n_flush++;
      if (oldest_verified() >= 0 && held_count() != 0) n_flush_verified++;
      for (int i = model.size() - 1; i >= 0; i--) if (model[i].state == HELD) model.delete(i);
      pend = 0;
      owed = 0;
      want = 0;
      write_pending = 1'b0;
    end else begin
      pend = pend + rec_stores - int'(capture);
      owed += rec_stores;
      want += rec_stores;
    end
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic set_traffic(input int unsigned write, input int unsigned rec,
                             input int unsigned take, input int unsigned req_ready,
                             input int unsigned err, input int unsigned merge,
                             input int unsigned flush, input int unsigned delay);
    p_write = write;
    p_rec = rec;
    p_take = take;
    p_req_ready = req_ready;
    p_err = err;
    p_merge = merge;
    p_merge_rsp = merge;
    p_flush = flush;
    max_delay = delay;
  endtask

  // Lets every held store be verified, as a resync does before a mode change
  task automatic settle_held();
    int unsigned budget;
    p_write = 0;
    p_rec = 0;
    p_flush = 0;
    p_req_ready = 80;
    force_takes = 1'b1;
    budget = 0;
    while ((held_count() != 0 || write_pending) && budget < 2000) begin
      step();
      budget++;
    end
    force_takes = 1'b0;
    want = 0;
    if (held_count() != 0) fail("held stores did not settle");
  endtask

  task automatic drain();
    int unsigned budget;
    settle_held();
    p_req_ready = 100;
    p_merge = 0;
    budget = 0;
    while (model.size() != 0 && budget < 5000) begin
      step();
      budget++;
    end
    run(MERGE_LAT + 2);
    if (model.size() != 0) fail($sformatf("%0d stores never released", model.size()));
    if (!fence_bus.sb_empty) fail("store buffer not empty after the drain");
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    cyc = 0;
    serial = 0;
    errors = 0;
    takes_on = 1'b1;
    force_takes = 1'b0;
    incoming = new_store();
    cfg_bus.cfg = '0;
    mode = MODE_ROLLBACK;
    cfg_bus.cfg.mode = mode;
    rcv_bus.busy = 1'b0;
    rcv_bus.discard = 1'b0;
    rcv_bus.drain = 1'b0;
    rcv_bus.seq_load = 1'b0;
    rcv_bus.seq_value = '0;
    rcv_bus.replay = 1'b0;
    rcv_bus.replay_end = 1'b0;
    rcv_bus.safe = 1'b0;
    lead_rec.last_seq = '1;
    lead_rec.peek_last_seq = '1;
    lead_rec.rec = '0;
    sbw_bus.wr = '0;
    sbw_bus.se = 1'b0;
    merge_bus.addr = '0;
    wr_bus.rsp_resp = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = 0;
    $display("store buffer testbench, seed %0d", seed);

    set_traffic(80, 60, 70, 60, 5, 40, 0, 60);
    apply_reset(RESET_CYCLES, 1'b0);

    // steady traffic with backpressure and slow responses
    set_traffic(80, 60, 70, 60, 5, 40, 0, 60);
    run(3000);

    // fill every entry with held stores, then release them
    set_traffic(100, 100, 0, 0, 0, 50, 0, 10);
    run(400);
    set_traffic(100, 80, 100, 30, 5, 50, 0, 60);
    run(800);

    // rollbacks with verified stores still queued behind slow responses
    set_traffic(80, 60, 50, 20, 5, 30, 2, 60);
    run(4000);

    // response errors
    set_traffic(80, 60, 80, 80, 40, 30, 0, 20);
    run(1500);

    // full array with a flush and error responses in flight
    set_traffic(100, 100, 0, 40, 30, 30, 0, 60);
    run(300);
    set_traffic(100, 100, 0, 40, 30, 30, 100, 60);
    run(1);
    set_traffic(80, 60, 80, 70, 10, 30, 1, 60);
    run(1000);

    // split mode, the compare is off and stores leave at once
    settle_held();
    mode = MODE_SPLIT;
    set_traffic(90, 70, 0, 70, 5, 40, 1, 30);
    run(2000);
    set_traffic(0, 0, 0, 100, 0, 0, 0, 30);
    run(100);
    mode = MODE_DETECT;

    // held stores present when split mode starts are released with the rest
    set_traffic(100, 100, 0, 50, 5, 40, 0, 30);
    run(200);
    mode = MODE_SPLIT;
    set_traffic(80, 60, 0, 70, 5, 40, 0, 30);
    run(300);
    set_traffic(80, 60, 0, 5, 5, 40, 0, 30);
    run(40);
    mode = MODE_DETECT;
    set_traffic(80, 60, 50, 5, 5, 40, 100, 30);
    run(2);

    // reset in mid-traffic, with a write waiting in the first cycle after it
    set_traffic(80, 60, 70, 50, 5, 40, 0, 60);
    run(700);
    apply_reset(RESET_CYCLES, 1'b1);
    set_traffic(80, 60, 70, 50, 5, 40, 0, 60);
    run(2000);

    drain();

    $display("captured %0d, released %0d, error responses %0d, merge hits %0d", n_capture,
             n_release, n_error_rsp, n_merge_hit);
    $display(
        "flushes %0d (%0d with verified stores queued), full cycles %0d, late takes %0d, double takes %0d",
        n_flush, n_flush_verified, n_full, n_late_take, n_take2);
    $display("merges on a freed slot that is written again %0d, illegal stores dropped %0d",
             n_guard, n_drop);
    if (n_full == 0 || n_flush_verified == 0 || n_error_rsp == 0 || n_merge_hit == 0 ||
        n_late_take == 0 || n_guard == 0 || n_drop == 0)
      fail("a required case was not reached");
    if (errors != 0) begin
      $display("store_buf: 0 passed, 1 failed");
      $fatal(1, "%0d errors", errors);
    end
    $display("store_buf: 1 passed, 0 failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
