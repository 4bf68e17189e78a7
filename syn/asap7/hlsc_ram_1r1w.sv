// One-write one-read RAM with a registered read port, mapped onto ASAP7 register-file macros.
module hlsc_ram_1r1w #(
    parameter int unsigned WIDTH,
    parameter int unsigned DEPTH
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // GEOMETRY
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned FLOP_LIMIT = 4096;  // bits kept in flops
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_ADDR_BITS = 7;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_BITS = COLUMNS * MACRO_BITS;

  if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

  end else begin : g_macros

    logic [MACRO_ADDR_BITS-1:0] macro_waddr;
    logic [MACRO_ADDR_BITS-1:0] macro_raddr;
    logic [ROW_BITS-1:0] write_row;
    logic [ROW_BITS-1:0] read_row;
    logic [PAD_BITS-1:0] pad_wdata;
    logic [PAD_BITS-1:0] pad_wmask;
    logic [PAD_BITS-1:0] row_rdata[ROWS];

    // ADDRESS SPLIT
    if (ADDR_BITS > MACRO_ADDR_BITS) begin : g_rows
      assign macro_waddr = waddr[MACRO_ADDR_BITS-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_BITS-1:0];
      assign write_row   = ROW_BITS'(waddr[ADDR_BITS-1:MACRO_ADDR_BITS]);
      assign read_row    = ROW_BITS'(raddr[ADDR_BITS-1:MACRO_ADDR_BITS]);
    end else begin : g_one_row
      assign macro_waddr = MACRO_ADDR_BITS'(waddr);
      assign macro_raddr = MACRO_ADDR_BITS'(raddr);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    // Unused columns of the last macro are masked off
    assign pad_wdata = PAD_BITS'(wdata);
    assign pad_wmask = PAD_BITS'({WIDTH{1'b1}});

    // MACRO ARRAY
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (re && read_row == ROW_BITS'(row)),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[row][column*MACRO_BITS+:MACRO_BITS]),
            .wclk     (clk),
            .wen_in   (we && write_row == ROW_BITS'(row)),
            .waddr_in (macro_waddr),
            .wdata_in (pad_wdata[column*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (pad_wmask[column*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // OUTPUT SELECT
    // Padding columns and unused row codes are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_BITS-1:0] selected;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_BITS-1:0] read_row_q;  // row whose word is on the outputs

      always_ff @(posedge clk) begin
        if (re) read_row_q <= read_row;
      end

      assign selected = row_rdata[read_row_q];
    end else begin : g_row_direct
      assign selected = row_rdata[0];
    end

    assign rdata = selected[WIDTH-1:0];

  end

endmodule
