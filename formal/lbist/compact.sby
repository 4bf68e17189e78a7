[tasks]
chains4
chains16
cover4
cover16

[options]
chains4: mode prove
chains16: mode prove
cover4: mode cover
cover16: mode cover
cover4: depth 10
cover16: depth 10
timeout 600

[engines]
chains4: abc pdr
chains16: abc pdr
cover4: smtbmc yices
cover16: smtbmc yices

[script]
chains4: read_slang hlsc_lbist_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_compact_proof.sv --top hlsc_lbist_compact_proof
cover4: read_slang hlsc_lbist_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_compact_proof.sv --top hlsc_lbist_compact_proof
# Sixteen chains fold onto the eight MISR lines, and the lines onto four pins
chains16: read_slang -G CHAINS=16 -G CHANNELS=4 hlsc_lbist_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_compact_proof.sv --top hlsc_lbist_compact_proof
cover16: read_slang -G CHAINS=16 -G CHANNELS=4 hlsc_lbist_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_compact_proof.sv --top hlsc_lbist_compact_proof
prep -flatten -top hlsc_lbist_compact_proof

[files]
../../rtl/lbist/hlsc_lbist_pkg.sv
../../rtl/lbist/hlsc_lbist_cfg_if.sv
../../rtl/lbist/hlsc_lbist_occ_if.sv
../../rtl/lbist/hlsc_lbist_dp_if.sv
../../rtl/lbist/hlsc_lbist_chan_if.sv
../../rtl/lbist/hlsc_lbist_line_if.sv
../../rtl/lbist/hlsc_lbist_res_if.sv
../../rtl/lbist/hlsc_lbist_compact.sv
../../rtl/lbist/hlsc_lbist_misr.sv
hlsc_lbist_compact_proof.sv
