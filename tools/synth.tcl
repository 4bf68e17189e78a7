# Words: FILELIST OUT_DIR [TOP [SDC [NAME=VALUE ..]]]
lassign $argv filelist out_dir top sdc_file
set parameters [lrange $argv 4 end]
if {$top eq ""} {
  set top hlsc_top
}
if {$sdc_file eq ""} {
  set sdc_file syn/hlsc_top.sdc
}
file mkdir $out_dir

# Units keep their borders in a build of the top, so that each has its own figures and
# can be proved on its own.
set unit_modules {
  hlsc_trace_in hlsc_rec_fifo hlsc_compare hlsc_store_buf hlsc_lead_port hlsc_load_repl
  hlsc_axi_mux hlsc_irq_sync hlsc_checkpoint hlsc_recovery hlsc_fault_mgr hlsc_regs
}
set units {
  u_trace_lead u_trace_trail u_fifo_lead u_fifo_trail u_compare u_store_buf u_lead_port
  u_load_repl u_axi_mux u_irq_sync u_checkpoint u_recovery u_fault_mgr u_regs
}

# LIBRARIES
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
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

# SETTINGS
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n
# SYNTH_THREADS limits the threads where the machine is shared
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
} else {
  set_thread_count 8
}
if {$top eq "hlsc_top"} {
  set_keep_hierarchy -in_place $unit_modules
}

set parameter_args {}
foreach parameter $parameters {
  lappend parameter_args -parameter $parameter
}
read_rtl -top $top {*}$parameter_args -ignore_assertions {*}$sources
link_design $top
read_sdc $sdc_file

# SYNTHESIS
synthesize -effort medium -stages $out_dir/stages
write_verilog $out_dir/$top.v

# WHOLE DESIGN
report_results
report_wns -max
report_tns -max
report_checks -path_count 40 -format end
report_checks -path_count 1
report_estimate

# PER UNIT
# A unit's worst path is the worst one that ends on one of its register or macro inputs.
proc unit_cells {unit} {
  return [get_cells -quiet "${unit}/*"]
}

proc unit_ends {unit} {
  set ends {}
  foreach pin [all_registers -data_pins] {
    if {[string match "${unit}/*" [get_full_name $pin]]} {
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

proc report_units {units file_name} {
  set summary [open $file_name w]
  puts $summary [format "%-14s %8s %10s %6s %10s" unit cells area_um2 macros slack_ps]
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
      set worst [expr {min($worst, [get_property $pin slack_max])}]
    }
    puts $summary [format "%-14s %8d %10.1f %6d %10.1f" $unit [llength $cells] $area $macros $worst]
  }
  close $summary

  foreach unit $units {
    puts "\nWORST PATH INTO $unit"
    report_checks -path_count 1 -to [unit_ends $unit]
  }
}

if {$top eq "hlsc_top"} {
  report_units $units $out_dir/units.txt
}

# PORT TO PORT
# Every combinational path from an input port to an output port, grouped by the two buses,
# with the deepest chain of cells and the units whose cells it passes.
proc bus_name {name} {
  return [regsub {\[[0-9]+\]$} $name ""]
}

proc cell_unit {cell} {
  if {[regexp {^([^./]+)[./]} [get_full_name $cell] -> unit]} {
    return $unit
  }
  return top
}

# Deepest chain of cells of the set that ends in cell, walking back over its input pins
proc chain_depth {cell inside depth_var} {
  upvar 1 $depth_var depth
  set name [get_full_name $cell]
  if {[dict exists $depth $name]} {
    return [dict get $depth $name]
  }
  set deepest 0
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    foreach net [get_nets -quiet -of_objects $pin] {
      foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
        set source [get_cells -quiet -of_objects $driver]
        if {[llength $source] == 1 && [dict exists $inside [get_full_name $source]]} {
          set deepest [expr {max($deepest, [chain_depth $source $inside depth])}]
        }
      }
    }
  }
  dict set depth $name [expr {$deepest + 1}]
  return [expr {$deepest + 1}]
}

proc report_port_paths {file_name} {
  set inputs {}
  foreach port [all_inputs -no_clocks] {
    dict set inputs [get_full_name $port] 1
  }
  set registers {}
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
  }
  set groups {}
  foreach out [all_outputs] {
    set out_name [get_full_name $out]
    set cone {}
    foreach cell [get_fanin -to $out -only_cells] {
      set name [get_full_name $cell]
      if {![dict exists $registers $name] && ![get_property $cell is_macro]} {
        dict set cone $name $cell
      }
    }
    foreach start [get_fanin -to $out -startpoints_only] {
      set in_name [get_full_name $start]
      if {![dict exists $inputs $in_name]} {
        continue
      }
      set inside {}
      foreach cell [get_fanout -from $start -only_cells] {
        set name [get_full_name $cell]
        if {[dict exists $cone $name]} {
          dict set inside $name $cell
        }
      }
      set depth {}
      set levels 0
      set units {}
      foreach name [dict keys $inside] {
        set cell [dict get $inside $name]
        set levels [expr {max($levels, [chain_depth $cell $inside depth])}]
        dict set units [cell_unit $cell] 1
      }
      set key "[bus_name $in_name] [bus_name $out_name]"
      if {![dict exists $groups $key]} {
        dict set groups $key [list 0 {} {} {}]
      }
      lassign [dict get $groups $key] worst worst_pair bits group_units
      if {$levels > $worst} {
        set worst $levels
        set worst_pair [list $in_name $out_name]
      }
      lappend bits "$in_name>$out_name"
      foreach unit [dict keys $units] {
        if {[lsearch -exact $group_units $unit] < 0} {
          lappend group_units $unit
        }
      }
      dict set groups $key [list $worst $worst_pair $bits $group_units]
    }
  }

  set summary [open $file_name w]
  puts $summary [format "%-16s %-18s %5s %6s  %s" from to pairs levels units]
  dict for {key value} $groups {
    lassign $key from to
    lassign $value worst worst_pair bits group_units
    puts $summary [format "%-16s %-18s %5d %6d  %s" $from $to [llength $bits] $worst \
      [join [lsort $group_units] ,]]
  }
  close $summary

  dict for {key value} $groups {
    lassign $value worst worst_pair
    lassign $worst_pair from to
    if {$from ne "rst_n"} {
      puts "\nPORT TO PORT $from TO $to"
      report_checks -path_count 1 -from [get_ports $from] -to [get_ports $to]
    }
  }
}

if {$top eq "hlsc_top"} {
  report_port_paths $out_dir/port_paths.txt
}
