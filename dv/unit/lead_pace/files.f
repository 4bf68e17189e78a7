rtl/hlsc_pkg.sv
rtl/hlsc_lead_pace.sv
rtl/chk/hlsc_lead_pace_ref_pkg.sv
rtl/chk/hlsc_lead_pace_chk.sv
rtl/chk/hlsc_lead_pace_bind.sv
dv/unit/lead_pace/tb_lead_pace.sv
