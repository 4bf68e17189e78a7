[tasks]
prove
decide
cover

[options]
prove: mode prove
prove: depth 2
decide: mode prove
decide: depth 2
cover: mode cover
cover: depth 12
timeout 1500
decide: timeout 600

[engines]
prove: smtbmc bitwuzla
decide: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --unroll-limit=200000 hlsc_pkg.sv hlsc_lead_pace.sv hlsc_lead_pace_ref_pkg.sv hlsc_lead_pace_proof.sv --top hlsc_lead_pace_proof
prep -flatten -top hlsc_lead_pace_proof
# The decide task takes the schedule and its invariants as given, which the prove task
# proves. Apart the two close several times faster than in one task.
prove: chformal -assert -remove n:p_decision
decide: chformal -assert2assume t:$check n:p_decision %d

[files]
../rtl/hlsc_pkg.sv
../rtl/hlsc_lead_pace.sv
../rtl/chk/hlsc_lead_pace_ref_pkg.sv
hlsc_lead_pace_proof.sv
