// Compactor lines with their valid tag.
interface hlsc_lbist_line_if #(
    parameter int unsigned MISR_W = 32
);

  logic [MISR_W-1:0] lines;
  logic              tag;

  modport compact(output lines, output tag);
  modport misr(input lines, input tag);
endinterface
