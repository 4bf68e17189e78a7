`timescale 1ns / 1ps

module hlsc_lbist_tb_cut #(
    parameter int CHAINS = 64,
    parameter int CHAIN_LEN = 128
) (
    input  logic              clk,
    input  logic              cut_clk,
    input  logic              cut_se,
    input  logic              cut_rst_n,
    input  logic [CHAINS-1:0] cut_si,
    output logic [CHAINS-1:0] cut_so
);

  import hlsc_lbist_tb_pkg::*;

  typedef logic [CHAINS-1:0] word_t;

  // NETLIST
  int flops;
  int gates;
  int unknowns;
  byte gate_kind[];
  int gate_in0[];
  int gate_in1[];
  int flop_d[];
  bit flop_unknown[];
  int flop_chain[];
  int flop_cell[];
  logic node[];

  // SCAN STATE
  // Cell k of every chain sits in ring slot (head + k) mod CHAIN_LEN, so a shift edge
  // moves the head instead of every bit.
  word_t ring[CHAIN_LEN];
  int head;
  word_t scan_out;

  // DEAD SCAN-OUT
  // A clamp holds cut_so at 0 while the chains go on shifting, as a broken scan path would
  bit so_clamp = 1'b0;

  assign cut_so = so_clamp ? '0 : scan_out;

  function automatic void clamp_scan_out(input bit on);
    so_clamp = on;
  endfunction

  // FAULT
  int fault_kind;
  int fault_node;
  logic fault_prev;  // driven value at the previous edge's evaluation
  logic fault_driven;
  word_t saved_ring[CHAIN_LEN];  // state before the latest shift or reset edge
  int saved_head;
  bit saved_valid;

  // INPUTS OF THE CURRENT CYCLE
  // Sampled at the falling edge of clk, so the CUT edge at the next rising edge sees the
  // values of its cycle whatever order the gated clock and the block's flops update in.
  logic cycle_se;
  logic cycle_rst_n;
  word_t cycle_si;
  longint cycle_index;
  longint last_edge_cycle;
  bit last_edge_capture;

  // EDGE COUNTS
  longint unsigned shift_edges;
  longint unsigned capture_edges;
  longint unsigned reset_edges;
  longint unsigned at_speed_edges;

  string table_name;

  // TABLE
  task automatic read_table(input string name);
    int    file;
    int    count;
    int    kind;
    int    in0;
    int    in1;
    int    value;
    int    table_chains;
    int    table_len;
    string line;

    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "CUT table %s cannot be opened", name);
    void'($fgets(line, file));
    count = $fscanf(file, "%d %d %d %d %d", flops, gates, unknowns, table_chains, table_len);
    if (count != 5) $fatal(1, "CUT table %s: bad header", name);
    if (table_chains != CHAINS || table_len != CHAIN_LEN || flops != CHAINS * CHAIN_LEN)
      $fatal(
          1,
          "CUT table %s is %0d chains of %0d, the bench has %0d of %0d",
          name,
          table_chains,
          table_len,
          CHAINS,
          CHAIN_LEN
      );

    gate_kind = new[gates];
    gate_in0 = new[gates];
    gate_in1 = new[gates];
    flop_d = new[flops];
    flop_unknown = new[flops];
    flop_chain = new[flops];
    flop_cell = new[flops];
    node = new[flops + gates];

    for (int g = 0; g < gates; g++) begin
      count = $fscanf(file, "%d %d %d", kind, in0, in1);
      if (count != 3 || kind < 0 || kind > 7 || in0 < 0 || in0 >= flops + g || in1 < 0 ||
          in1 >= flops + g)
        $fatal(1, "CUT table %s: bad gate %0d", name, g);
      gate_kind[g] = byte'(kind);
      gate_in0[g]  = in0;
      gate_in1[g]  = in1;
    end
    for (int f = 0; f < flops; f++) begin
      count = $fscanf(file, "%d", value);
      if (count != 1 || value < 0 || value >= flops + gates)
        $fatal(1, "CUT table %s: bad input of flop %0d", name, f);
      flop_d[f] = value;
      flop_chain[f] = f / CHAIN_LEN;
      flop_cell[f] = f % CHAIN_LEN;
      flop_unknown[f] = 1'b0;
    end
    for (int x = 0; x < unknowns; x++) begin
      count = $fscanf(file, "%d", value);
      if (count != 1 || value < 0 || value >= flops)
        $fatal(1, "CUT table %s: bad unknown flop %0d", name, x);
      flop_unknown[value] = 1'b1;
    end
    $fclose(file);
  endtask

  function automatic logic [CHAINS-1:0] unknown_chains();
    logic [CHAINS-1:0] mask;
    mask = '0;
    for (int f = 0; f < flops; f++) if (flop_unknown[f]) mask[flop_chain[f]] = 1'b1;
    return mask;
  endfunction

  // FAULTS
  function automatic void set_fault(input int kind, input int node_index);
    fault_kind  = kind;
    fault_node  = node_index;
    fault_prev  = 1'bx;
    saved_valid = 1'b0;
  endfunction

  function automatic bit transition_fault();
    return fault_kind == FAULT_STR || fault_kind == FAULT_STF;
  endfunction

  function automatic logic faulted(input logic value, input bit at_speed);
    case (fault_kind)
      FAULT_SA0: return 1'b0;
      FAULT_SA1: return 1'b1;
      FAULT_STR: return at_speed ? fault_prev & value : value;
      FAULT_STF: return at_speed ? fault_prev | value : value;
      default:   return value;
    endcase
  endfunction

  // CLOUD
  function automatic int slot(input int position);
    int index;
    index = head + position;
    if (index >= CHAIN_LEN) index -= CHAIN_LEN;
    return index;
  endfunction

  function automatic void evaluate(input bit at_speed);
    logic a;
    logic b;
    logic value;
    for (int f = 0; f < flops; f++) node[f] = ring[slot(flop_cell[f])][flop_chain[f]];
    if (fault_kind != FAULT_NONE && fault_node < flops) begin
      fault_driven = node[fault_node];
      node[fault_node] = faulted(fault_driven, at_speed);
    end
    for (int g = 0; g < gates; g++) begin
      a = node[gate_in0[g]];
      b = node[gate_in1[g]];
      case (gate_kind[g])
        0: value = a & b;
        1: value = a | b;
        2: value = a ^ b;
        3: value = ~(a & b);
        4: value = ~(a | b);
        5: value = ~(a ^ b);
        6: value = ~a;
        default: value = a;
      endcase
      if (fault_kind != FAULT_NONE && flops + g == fault_node) begin
        fault_driven = value;
        value = faulted(value, at_speed);
      end
      node[flops+g] = value;
    end
  endfunction

  function automatic logic unknown_bit();
`ifdef VERILATOR
    return 1'($urandom());
`else
    return 1'bx;
`endif
  endfunction

  // EDGES
  function automatic void save_state();
    saved_ring  = ring;
    saved_head  = head;
    saved_valid = 1'b1;
  endfunction

  function automatic void capture_edge(input bit at_speed);
    word_t next_ring[CHAIN_LEN];
    word_t current_ring[CHAIN_LEN];
    int    current_head;

    // A transition fault compares with the node at the previous edge. After a shift or
    // reset edge that value comes from the state saved before that edge.
    if (at_speed && transition_fault() && !last_edge_capture) begin
      if (saved_valid) begin
        current_ring = ring;
        current_head = head;
        ring = saved_ring;
        head = saved_head;
        evaluate(1'b0);
        fault_prev = fault_driven;
        ring = current_ring;
        head = current_head;
      end else begin
        fault_prev = 1'bx;
      end
    end

    evaluate(at_speed);
    if (transition_fault()) fault_prev = fault_driven;
    next_ring = ring;
    for (int f = 0; f < flops; f++) begin
      next_ring[slot(flop_cell[f])][flop_chain[f]] = flop_unknown[f] ? unknown_bit() :
          node[flop_d[f]];
    end
    ring = next_ring;
  endfunction

  function automatic void shift_edge(input word_t scan_in);
    head = head == 0 ? CHAIN_LEN - 1 : head - 1;
    ring[head] = scan_in;
  endfunction

  function automatic void fill(input logic value, input bit random);
    for (int k = 0; k < CHAIN_LEN; k++) begin
      for (int c = 0; c < CHAINS; c++) ring[k][c] = random ? 1'($urandom()) : value;
    end
  endfunction

  // INITIAL STATE
  initial begin
    string init_kind;
    fault_kind = FAULT_NONE;
    fault_node = 0;
    fault_prev = 1'bx;
    saved_valid = 1'b0;
    head = 0;
    cycle_index = 0;
    last_edge_cycle = -2;
    last_edge_capture = 1'b0;
    shift_edges = 0;
    capture_edges = 0;
    reset_edges = 0;
    at_speed_edges = 0;
    table_name = $sformatf("dv/tests/cases/hlsc_lbist_cut_%0dx%0d.tbl", CHAINS, CHAIN_LEN);
    void'($value$plusargs("cut_table=%s", table_name));
    read_table(table_name);
    init_kind = "unknown";
    void'($value$plusargs("cut_init=%s", init_kind));
    fill(1'bx, init_kind == "random");
    scan_out = ring[slot(CHAIN_LEN-1)];
  end

  always @(negedge clk) begin
    cycle_se <= cut_se;
    cycle_rst_n <= cut_rst_n;
    cycle_si <= cut_si;
    cycle_index <= cycle_index + 1;
  end

  always @(posedge cut_clk) begin
    bit at_speed;
    at_speed = last_edge_cycle == cycle_index - 1;
    if (cycle_rst_n === 1'b0) begin
      if (transition_fault()) save_state();
      fill(1'b0, 1'b0);
      last_edge_capture = 1'b0;
      reset_edges++;
    end else if (cycle_rst_n !== 1'b1 || $isunknown(cycle_se)) begin
      fill(1'bx, 1'b0);
      last_edge_capture = 1'b0;
      saved_valid = 1'b0;
    end else if (cycle_se) begin
      if (transition_fault()) save_state();
      shift_edge(cycle_si);
      last_edge_capture = 1'b0;
      shift_edges++;
    end else begin
      capture_edge(at_speed);
      last_edge_capture = 1'b1;
      capture_edges++;
      if (at_speed) at_speed_edges++;
    end
    last_edge_cycle = cycle_index;
    scan_out <= ring[slot(CHAIN_LEN-1)];
  end

endmodule
