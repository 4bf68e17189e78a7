# gatesyn script: synthesis of the subsystem for ASAP7 at the slow corner.
# Words: FILELIST OUT_DIR [SDC]
lassign $argv filelist out_dir sdc_file
if {$sdc_file eq ""} {
  set sdc_file syn/hlsc_top.sdc
}
file mkdir $out_dir

# Units reported on their own, by instance name in the flat netlist
set units {
  u_trace_lead u_trace_trail u_fifo_lead u_fifo_trail u_compare u_store_buf u_lead_port
  u_load_repl u_axi_mux u_irq_sync u_checkpoint u_recovery u_fault_mgr u_regs
}

# LIBRARIES
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir  $platform/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeregfile_128x64.lib]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# SOURCES
set sources {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend sources $line
  }
}
close $handle

set_design_rules -same_polarity -no_loops
set_thread_count 8
read_rtl -top hlsc_top -ignore_assertions {*}$sources
link_design hlsc_top
read_sdc $sdc_file

# SYNTHESIS
synthesize -effort medium -stages $out_dir/stages
write_verilog $out_dir/hlsc_top.v

# WHOLE DESIGN
report_results
report_design_area
report_memories
report_wns -max
report_tns -max
report_checks -path_count 40 -format end
report_checks -path_count 1

# PER UNIT
# Cells go to a unit by the instance prefix of their flat name. A unit's worst path is the
# worst one that ends on one of its register or macro inputs.
proc unit_cells {unit} {
  return [get_cells -quiet "${unit}.*"]
}

proc unit_ends {unit} {
  set ends {}
  foreach pin [all_registers -data_pins] {
    if {[string match "${unit}.*" [get_full_name $pin]]} {
      lappend ends $pin
    }
  }
  foreach cell [unit_cells $unit] {
    if {[get_property $cell is_macro]} {
      foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
        lappend ends $pin
      }
    }
  }
  return $ends
}

set summary {}
foreach unit $units {
  set cells [unit_cells $unit]
  set area 0.0
  set macros 0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
    if {[get_property $cell is_macro]} {
      incr macros
    }
  }
  set worst 1e30
  foreach pin [unit_ends $unit] {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  lappend summary [format "%-14s %8d %12.2f %4d %10.1f" $unit [llength $cells] $area $macros $worst]
}

puts "\nUNIT SUMMARY (unit, cells, area um2, macros, worst slack ps)"
foreach line $summary {
  puts $line
}

foreach unit $units {
  puts "\nWORST PATH INTO $unit"
  report_checks -path_count 1 -to [unit_ends $unit]
}
