// Side-effecting region match of one address.
module hlsc_lead_port_region
  import hlsc_pkg::*;
(
    input  hlsc_region_t [NUM_REGIONS-1:0] region,
    input  logic         [     ADDR_W-1:0] addr,
    output logic                           hit
);

  always_comb begin
    hit = 1'b0;
    for (int i = 0; i < NUM_REGIONS; i++) begin
      if (region[i].en && (((addr ^ region[i].base) & region[i].mask) == '0)) hit = 1'b1;
    end
  end

endmodule
