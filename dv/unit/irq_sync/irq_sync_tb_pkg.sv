// Core models and record helpers for the interrupt synchronizer testbench.
package irq_sync_tb_pkg;
  import hlsc_pkg::*;

  // RECORDS AS THE MODEL SEES THEM
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    rec_kind_e        kind;
    trap_kind_e       trap_kind;
    logic [XLEN-1:0]  cause;
  } item_t;

  function automatic hlsc_rec_t to_rec(item_t item);
    hlsc_rec_t r;
    r           = '0;
    r.seq       = item.seq;
    r.kind      = item.kind;
    r.trap_kind = item.trap_kind;
    r.pc        = {16'h0, item.seq};
    if (item.kind == KIND_TRAP) r.val = item.cause;
    if (item.kind == KIND_WFI) r.insn = 32'h1050_0073;
    return r;
  endfunction

  function automatic bit same_item(item_t a, item_t b);
    return a.seq == b.seq && a.kind == b.kind && a.trap_kind == b.trap_kind && a.cause == b.cause;
  endfunction

  function automatic string item_str(item_t item);
    return $sformatf("#%0d %s/%s cause %h", item.seq, item.kind.name(), item.trap_kind.name(),
                     item.cause);
  endfunction

  function automatic logic [IRQ_W-1:0] line_of_cause(logic [XLEN-1:0] cause);
    logic [IRQ_W-1:0] line;
    line = '0;
    for (int i = 0; i < IRQ_W; i++) begin
      if (cause[4:0] == IRQ_CAUSE[i]) line[i] = 1'b1;
    end
    return line;
  endfunction

  // PROGRAM
  // The program is a fixed function of the record number, so that a core that takes the
  // same interrupts at the same numbers retires the same records again.
  function automatic int unsigned mix(logic [SEQ_W-1:0] n, int unsigned salt);
    int unsigned h;
    h = (int'(n) + 1) * 32'h9E37_79B1 + salt * 32'h85EB_CA6B;
    h = h ^ (h >> 15);
    h = h * 32'hC2B2_AE35;
    return h ^ (h >> 13);
  endfunction

  // Architectural state that a state load restores
  typedef struct {
    logic [SEQ_W-1:0] next_seq;
    int               frames;
    int               left[2];
    bit               nmi_active;
    int               nmi_wfi_left;  // NMI handlers still to run their WFI
  } arch_t;

  class core_model;
    string name;
    arch_t arch;
    bit    sleeping;
    int    wfi_period;     // one WFI every so many numbers of ordinary code, 0 for none
    int    exc_period;
    int    handler_min;
    int    handler_max;
    bit    masked[int];    // numbers at which the program keeps interrupts disabled
    bit    inserted[int];  // numbers at which the program holds an extra WFI
    int    nmi_wfi_at;     // an NMI handler with this many records left runs a WFI, 0 for none
    bit    loads[int];     // numbers at which ordinary code holds a load
    int    read_wait;      // cycles a load waits for its read once presented, 0 retires at once
    bit    read_open;
    int    read_left;
    int    wake_delay;     // cycles from a wake to the next boundary
    int    wake_left;
    bit    quiet;          // a read is accepted, so no interrupt up to quiet_until
    logic  [SEQ_W-1:0] quiet_until;

    function new(string name);
      this.name   = name;
      wfi_period  = 41;
      exc_period  = 97;
      handler_min = 2;
      handler_max = 6;
      nmi_wfi_at  = 0;
      read_wait   = 0;
      wake_delay  = 0;
      reset();
    endfunction

    function void reset();
      arch.next_seq     = '0;
      arch.frames       = 0;
      arch.left[0]      = 0;
      arch.left[1]      = 0;
      arch.nmi_active   = 1'b0;
      arch.nmi_wfi_left = 0;
      sleeping          = 1'b0;
      read_open         = 1'b0;
      wake_left         = 0;
      quiet             = 1'b0;
    endfunction

    function void load(arch_t state);
      arch      = state;
      sleeping  = 1'b0;
      read_open = 1'b0;
      wake_left = 0;
      quiet     = 1'b0;
    endfunction

    // Interrupts are enabled outside handlers, except in one quarter of the code
    function bit mie_on(logic [SEQ_W-1:0] n);
      return arch.frames == 0 && !masked.exists(int'(n)) && ((n >> 6) & 3) != 3;
    endfunction

    function void push_frame(logic [SEQ_W-1:0] n, int salt);
      arch.left[arch.frames] = handler_min + int'(mix(n, salt) % handler_max);
      arch.frames++;
    endfunction

    function bit ordinary_wfi(logic [SEQ_W-1:0] n);
      return inserted.exists(int'(n)) || (wfi_period != 0 && mix(n, 3) % wfi_period == 0);
    endfunction

    function bit ordinary_load(logic [SEQ_W-1:0] n);
      return loads.exists(int'(n)) || mix(n, 6) % 4 == 0;
    endfunction

    // The record at the next boundary is a load of ordinary code, so no interrupt is taken
    function bit load_next(logic [IRQ_W-1:0] irq, bit nmi);
      logic [SEQ_W-1:0] n;
      n = arch.next_seq;
      if (nmi && !arch.nmi_active) return 1'b0;
      if (irq != '0 && mie_on(n)) return 1'b0;
      if (arch.frames > 0 || ordinary_wfi(n)) return 1'b0;
      if (exc_period != 0 && mix(n, 4) % exc_period == 0) return 1'b0;
      return ordinary_load(n);
    endfunction

    // One retirement at a boundary. The inputs are those of the current cycle.
    function item_t next_item(logic [IRQ_W-1:0] irq, bit nmi);
      item_t             item;
      logic  [SEQ_W-1:0] n;
      bit                take_nmi;
      bit                take_irq;
      n        = arch.next_seq;
      item     = '0;
      item.seq = n;
      take_nmi = nmi && !arch.nmi_active;
      take_irq = irq != '0 && mie_on(n);
      // A core retires a load whose read was accepted before it takes any interrupt
      if (quiet && seq_at_or_before(n, quiet_until)) begin
        take_nmi = 1'b0;
        take_irq = 1'b0;
        if (n == quiet_until) quiet = 1'b0;
      end
      if (take_nmi) begin
        item.kind       = KIND_TRAP;
        item.trap_kind  = TRAP_NMI;
        item.cause      = NMI_CAUSE;
        arch.nmi_active = 1'b1;
        push_frame(n, 1);
      end else if (take_irq) begin
        item.kind      = KIND_TRAP;
        item.trap_kind = TRAP_IRQ;
        // The line taken rotates with the record number, so that no line starves
        for (int j = 0; j < IRQ_W; j++) begin
          int i;
          i = int'((mix(n, 7) + j) % IRQ_W);
          if (irq[i] && item.cause == '0) item.cause = {1'b1, 26'd0, IRQ_CAUSE[i]};
        end
        push_frame(n, 2);
      end else if (arch.frames > 0) begin
        if (arch.left[arch.frames-1] > 0) begin
          // Only an NMI handler, the top frame while one is in service, may hold the WFI
          if (arch.nmi_active && arch.nmi_wfi_left > 0 && nmi_wfi_at != 0 &&
              arch.left[arch.frames-1] == nmi_wfi_at) begin
            item.kind = KIND_WFI;
            sleeping  = 1'b1;
            arch.nmi_wfi_left--;
          end else begin
            item.kind = KIND_OTHER;
          end
          arch.left[arch.frames-1]--;
        end else begin
          item.kind = KIND_MRET;
          arch.frames--;
          arch.nmi_active = 1'b0;
        end
      end else if (ordinary_wfi(n)) begin
        item.kind = KIND_WFI;
        sleeping  = 1'b1;
      end else if (exc_period != 0 && mix(n, 4) % exc_period == 0) begin
        item.kind      = KIND_TRAP;
        item.trap_kind = TRAP_EXC;
        item.cause     = 32'd11;
        push_frame(n, 5);
      end else begin
        item.kind = ordinary_load(n) ? KIND_LOAD : KIND_OTHER;
      end
      arch.next_seq = n + 1'b1;
      return item;
    endfunction

    // The next records as the core would retire them, the first with these inputs and the
    // later ones without an interrupt, up to and including a WFI. The state is kept.
    function void predict(logic [IRQ_W-1:0] irq, bit nmi, int count, ref item_t out[$]);
      arch_t             saved;
      bit                saved_sleeping;
      bit                saved_quiet;
      logic  [SEQ_W-1:0] saved_until;
      out            = {};
      saved          = arch;
      saved_sleeping = sleeping;
      saved_quiet    = quiet;
      saved_until    = quiet_until;
      if (!sleeping || irq != '0 || nmi) begin
        for (int k = 0; k < count; k++) begin
          item_t item;
          item = (k == 0) ? next_item(irq, nmi) : next_item('0, 1'b0);
          out.push_back(item);
          if (item.kind == KIND_WFI) break;
        end
      end
      arch        = saved;
      sleeping    = saved_sleeping;
      quiet       = saved_quiet;
      quiet_until = saved_until;
    endfunction

    // Retire up to width records under the fence. With read_wait set, a load is presented
    // at its boundary and retires read_wait cycles later whatever the inputs are then. A WFI
    // that already sees a line or the NMI does not sleep, and the read of a load right after
    // it is presented in the WFI's own cycle.
    function void step(logic [IRQ_W-1:0] irq, bit nmi, bit fence_en, logic [SEQ_W-1:0] fence_seq,
                       int width, ref item_t out[$], ref arch_t snaps[$]);
      out   = {};
      snaps = {};
      if (sleeping) begin
        if (irq != '0 || nmi) begin
          sleeping  = 1'b0;
          wake_left = wake_delay;
        end else begin
          return;
        end
      end
      if (wake_left > 0) begin
        wake_left--;
        return;
      end
      for (int k = 0; k < width; k++) begin
        if (fence_en && !seq_at_or_before(arch.next_seq, fence_seq)) break;
        if (read_wait != 0) begin
          if (!read_open && load_next(irq, nmi)) begin
            read_open = 1'b1;
            read_left = read_wait;
          end
          if (read_open && read_left > 0) begin
            read_left--;
            break;
          end
          if (read_open) begin
            item_t item;
            item          = '0;
            item.seq      = arch.next_seq;
            item.kind     = KIND_LOAD;
            arch.next_seq = arch.next_seq + 1'b1;
            read_open     = 1'b0;
            out.push_back(item);
            snaps.push_back(arch);
            continue;
          end
        end
        out.push_back(next_item(irq, nmi));
        snaps.push_back(arch);
        if (sleeping) begin
          if (read_wait != 0 && wake_delay == 0 && (irq != '0 || nmi) && load_next(irq, nmi) &&
              (!fence_en || seq_at_or_before(arch.next_seq, fence_seq))) begin
            sleeping  = 1'b0;
            read_open = 1'b1;
            read_left = read_wait - 1;
          end
          break;
        end
      end
    endfunction
  endclass

endpackage
