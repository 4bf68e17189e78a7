// Tester scan-in channels after their input flops.
interface hlsc_lbist_chan_if #(
    parameter int unsigned CHANNELS = 4
);

  logic [CHANNELS-1:0] bits;

  modport decomp(output bits);
  modport compact(input bits);
endinterface
