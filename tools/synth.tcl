# usage: gatesyn tools/synth.tcl FILE_LIST SDC OUT_DIR [TOP [NAME=VALUE..]]
# A top other than bk_cache is one unit built alone for a unit-by-unit equivalence check.
lassign $argv file_list sdc out_dir top
set parameters [lrange $argv 4 end]
if {$top eq ""} {
  set top bk_cache
}
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
}

set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner cells first, since the first library sets the time unit, then the macros
set libraries {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libraries $lib_dir/asap7sc7p5t_$group
}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_32x46 fakeregfile_128x64} {
  lappend libraries $lib_dir/$macro.lib
}
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# sources
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $handle
# Flop FIFOs of wide structs pass the default limit of 4096 bits (the port response buffer holds 8 x 522).
# Arrays that belong in macros reach them through the RAM wrappers, so the limit only guards against a
# RAM written outside them.
set_memory_limit 16384

# registers hold the value of the text, never its complement, so that the equivalence check can pair them
set_design_rules -same_polarity

set options {}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl -top $top -define BK_ASAP7_MACROS {*}$options $sources
set_reset_inputs rst_n

read_sdc $sdc
# the inner stages guide the equivalence check and leave the netlist as it is
synthesize -stages $out_dir/stages

# worst path and register count per unit, by its endpoints and cell names, and the arbitration stage from
# the port unit into T1
proc report_units {out_dir top} {
  if {$top eq "bk_home"} {
    set units {u_in u_in.* u_dir u_dir.* u_tt u_tt.* u_db u_db.* u_mem u_mem.* u_rsp u_rsp.* u_regs u_regs.*}
  } else {
    set units {u_port u_port.* u_tag_pipe g_pipe*u_tag_pipe.* u_data u_data.* u_mshr u_mshr.* u_host u_host.*
               u_evict u_evict.* u_mem u_mem.* u_maint u_maint.* u_regs u_regs.*}
  }
  set groups {}
  foreach {name pattern} $units {
    lappend groups $name [list -to [get_cells -quiet $pattern]]
  }
  if {$top eq "bk_home"} {
    lappend groups pick_to_match [list -from [get_cells -quiet u_dir.*] -to [get_cells -quiet u_tt.*]]
  } else {
    set tag_t1 {g_pipe*u_tag_pipe.t1_* g_pipe*u_tag_pipe.u_tags.*}
    lappend groups arbitration [list -from [get_cells -quiet u_port.*] -to [get_cells -quiet $tag_t1]]
  }

  # registers by the unit whose instance name they begin with
  set total 0
  set other 0
  foreach {name pattern} $units {
    set registers($name) 0
  }
  foreach cell [all_registers -cells] {
    set full [get_full_name $cell]
    set found 0
    foreach {name pattern} $units {
      if {[string match $pattern $full]} {
        incr registers($name)
        set found 1
        break
      }
    }
    if {!$found} {
      incr other
    }
    incr total
  }
  set registers(arbitration) "-"
  set registers(pick_to_match) "-"

  set summary [list [format "%-12s %10s %10s  %s" group slack registers endpoint]]
  set paths {}
  foreach {name options} $groups {
    set scratch $out_dir/units_$name.tmp
    report_checks {*}$options -path_count 1 > $scratch
    set handle [open $scratch]
    set text [read $handle]
    close $handle
    file delete $scratch
    set slack "-"
    set endpoint "no timed path"
    regexp {(-?[0-9.]+)\s+slack} $text -> slack
    regexp {arrival at (\S+)} $text -> endpoint
    lappend summary [format "%-12s %10s %10s  %s" $name $slack $registers($name) $endpoint]
    append paths "== $name\n$text\n"
  }
  lappend summary [format "%-12s %10s %10s  %s" other - $other "registers outside the units"]
  lappend summary [format "%-12s %10s %10s  %s" total - $total "registers of the design"]
  set handle [open $out_dir/units.rpt w]
  puts $handle [join $summary "\n"]
  puts $handle ""
  puts -nonewline $handle $paths
  close $handle
  puts [join $summary "\n"]
}

report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
write_netlist $out_dir/$top.v

# the libraries in the order read, for the equivalence check
set handle [open $out_dir/libraries.txt w]
puts $handle [join $libraries "\n"]
close $handle

# macro count, taken from the cell report
set macros [open $out_dir/macros.rpt w]
set handle [open $out_dir/cells.rpt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {fake(ram|regfile)} $line]} {
    puts $macros [string trim $line]
  }
}
close $handle
close $macros

if {$top eq "bk_cache" || $top eq "bk_home"} {
  report_units $out_dir $top
}
