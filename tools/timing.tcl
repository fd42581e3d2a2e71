# laypnr script: setup at the slow corner and hold at the fast corner of one netlist or layout
#   TIMING_TOP=T TIMING_SDC=FILE TIMING_OUT=DIR and either TIMING_NETLIST=FILE.v, or
#   TIMING_DEF=FILE.def with TIMING_SPEF=FILE.spef for a routed unit
# A netlist is timed with an ideal clock and no wires. A layout is timed with its
# propagated clock and the parasitics extracted by the flow.

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "timing.tcl: $name is not set"
  }
  return $default
}

set top [setting TIMING_TOP]
set out [setting TIMING_OUT]
file mkdir $out

# Libraries
# The ASAP7 RVT cells at SS (0.63 V, 100 C) and FF (0.77 V, 25 C). The RAM macros have a
# single typical library, read at both corners.
set platform $::env(FLOW_HOME)/platforms/asap7
set corner_tags {WC SS BC FF}
set cell_libraries {
  asap7sc7p5t_SIMPLE_RVT_%s_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_%s_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_%s_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_%s_nldm_220122.lib.gz
  asap7sc7p5t_SEQ_RVT_%s_nldm_220123.lib
}
set macros {
  fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 fakeram_256x128
  fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
define_corners WC BC
foreach {corner tag} $corner_tags {
  foreach library $cell_libraries {
    read_liberty -corner $corner $platform/lib/NLDM/[format $library $tag]
  }
  foreach macro $macros {
    read_liberty -corner $corner $platform/lib/NLDM/$macro.lib
  }
}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

# Design
set layout [expr {[setting TIMING_DEF none] ne "none"}]
if {$layout} {
  read_def [setting TIMING_DEF]
} else {
  read_verilog [setting TIMING_NETLIST]
  link_design $top
}
read_sdc [setting TIMING_SDC]

# Unbuffered nets
# Before layout a net of more than 256 loads is taken as ideal, with no delay through its
# driver and a 20 ps slew, because layout replaces it by a buffer tree. The nets are listed
# in ideal_nets.txt. A port cannot be made ideal this way, and recovery and removal mean
# little before the reset tree is built, so a netlist is judged on its data pins alone
# (the clk group) and the reset checks are only listed.
set ideal_nets {}
if {!$layout} {
  foreach net [get_nets -hierarchical *] {
    set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
    if {[llength $loads] <= 256} {
      continue
    }
    set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $drivers] == 0} {
      continue
    }
    foreach driver $drivers {
      set cell [get_cells -of_objects $driver]
      set inputs [get_pins -of_objects $cell -filter "direction == input"]
      foreach corner {WC BC} {
        foreach input $inputs {
          # A register's data and reset pins have no arc to its output, only its clock has
          catch {set_assigned_delay -cell -corner $corner -from $input -to $driver 0}
        }
        set_assigned_transition -corner $corner 20 $driver
      }
    }
    lappend ideal_nets "[get_full_name $net] [llength $loads]"
  }
}
set handle [open $out/ideal_nets.txt w]
foreach entry $ideal_nets {
  puts $handle $entry
}
close $handle

set wiring_faults -
if {$layout} {
  set_propagated_clock [all_clocks]
  read_spef [setting TIMING_SPEF]
  set wiring_faults [check_wiring]
}

# Port delays
# Every port but the clock must carry its own minimum and maximum delay. The constraints
# are read back from write_sdc, which gives each kind of delay on a line of its own.
write_sdc $out/constraints.sdc
set handle [open $out/constraints.sdc]
set written [read $handle]
close $handle
set delays [dict create]
foreach line [split $written \n] {
  if {![regexp {^set_(input|output)_delay .*-(min|max)} $line -> direction kind]} {
    continue
  }
  set ports {}
  if {![regexp {get_ports \{([^\}]*)\}} $line -> ports]} {
    regexp {get_ports (\S+)\]} $line -> ports
  }
  foreach port $ports {
    dict set delays $port $kind 1
  }
}
set missing {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  foreach kind {min max} {
    if {![dict exists $delays $name $kind]} {
      lappend missing "$name -$kind"
    }
  }
}

# Reports
set groups {}
if {!$layout} {
  set groups {-path_group clk}
  report_checks -path_group asynchronous -path_delay min_max -format end \
    -group_path_count 100000 -slack_max 0 > $out/reset_checks_before_tree.txt
}
report_checks {*}$groups -path_delay max -corner WC -group_path_count 10 > $out/setup_wc.txt
report_checks {*}$groups -path_delay min -corner BC -group_path_count 10 > $out/hold_bc.txt
report_checks {*}$groups -path_delay max -corner WC -format end -group_path_count 100000 \
  -slack_max 0 > $out/setup_wc_violators.txt
report_checks {*}$groups -path_delay min -corner BC -format end -group_path_count 100000 \
  -slack_max 0 > $out/hold_bc_violators.txt

# Summary
# The worst slack at each corner is the least of the worst path of each group.
proc worst_slack {groups delay corner file} {
  report_checks {*}$groups -path_delay $delay -corner $corner -format end -group_path_count 1 \
    -endpoint_path_count 1 > $file
  set handle [open $file]
  set slack none
  foreach line [split [read $handle] \n] {
    if {[regexp {(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+\((MET|VIOLATED)\)\s*$} $line -> required actual value]} {
      if {$slack eq "none" || $value < $slack} {
        set slack $value
      }
    }
  }
  close $handle
  return $slack
}

proc count_violators {file} {
  set handle [open $file]
  set count 0
  foreach line [split [read $handle] \n] {
    if {[regexp {\(VIOLATED\)} $line]} {
      incr count
    }
  }
  close $handle
  return $count
}

set setup [worst_slack $groups max WC $out/setup_wc_worst.txt]
set hold [worst_slack $groups min BC $out/hold_bc_worst.txt]
set handle [open $out/summary.tsv w]
puts $handle "check\tcorner\tworst_slack_ps\tfailing_ends"
puts $handle "setup\tWC\t$setup\t[count_violators $out/setup_wc_violators.txt]"
puts $handle "hold\tBC\t$hold\t[count_violators $out/hold_bc_violators.txt]"
puts $handle "ports_without_delay\t-\t-\t[llength $missing]"
puts $handle "wiring_faults\t-\t-\t$wiring_faults"
close $handle
set handle [open $out/ports_without_delay.txt w]
foreach entry $missing {
  puts $handle $entry
}
close $handle
