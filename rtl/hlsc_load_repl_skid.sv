// Two-entry skid stage that passes its input straight through while empty, with a registered full.
module hlsc_load_repl_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,   // taken whenever high, never while full
    input  logic [WIDTH-1:0] in_data,
    output logic             full,
    output logic             held,       // an entry waits here
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic [1:0][WIDTH-1:0] data_q;
  logic [1:0] count_q;
  logic wr_q;
  logic rd_q;
  logic push;
  logic pop;

  assign held = (count_q != '0);
  assign full = (count_q == 2'd2);
  assign out_valid = held || in_valid;
  assign out_data = held ? data_q[rd_q] : in_data;

  // An input that the output takes at once is never stored.
  assign pop = held && out_ready;
  assign push = in_valid && (held || !out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      wr_q    <= 1'b0;
      rd_q    <= 1'b0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
      if (push) wr_q <= !wr_q;
      if (pop) rd_q <= !rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (push) data_q[wr_q] <= in_data;
  end

endmodule
