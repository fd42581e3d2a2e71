# gatesyn script: one top at the slow ASAP7 corner, with the reports of make synth
#   gatesyn tools/synth.tcl top=T files=LIST.f sdc=FILE out=DIR [margin=FILE] [keep=M,M..]
#     [threads=N] [stages=DIR] [NAME=VALUE..]
# Run it from rtl/. Other NAME=VALUE words set parameters of the top. The margin file holds
# derates that apply while the netlist is built and not to the reports. Modules named by
# keep stay modules, so that each gets its own figures. The stages
# folder guides the equivalence check of the netlist and does not change it.

set options [dict create keep {} threads 8 margin {} stages {}]
set parameters {}
foreach word $argv {
  if {![regexp {^([A-Za-z_][A-Za-z0-9_]*)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected KEY=VALUE, got '$word'"
  }
  if {$key in {top files sdc out margin keep threads stages}} {
    dict set options $key $value
  } else {
    lappend parameters $key=$value
  }
}
foreach key {top files sdc out} {
  if {![dict exists $options $key]} {
    error "synth.tcl: $key= is missing"
  }
}
set top [dict get $options top]
set out [dict get $options out]
file mkdir $out

# Libraries
# The slow corner (SS, 0.63 V, 100 C) of the platform's RVT cells. The first library sets
# the units (ps, fF). The RAM macros have one typical corner only, and come last.
set platform $env(FLOW_HOME)/platforms/asap7
set cell_libraries {
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
}
set macros {
  fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 fakeram_256x128
  fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
foreach library $cell_libraries {
  read_liberty $platform/lib/NLDM/$library
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Sources
# A file list holds file names and nested "-f LIST" lines, relative to rtl/.
proc file_list {name} {
  set handle [open $name]
  set words [regexp -all -inline {\S+} [read $handle]]
  close $handle
  set files {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend files {*}[file_list [lindex $words $index]]
    } else {
      lappend files $word
    }
  }
  return $files
}

# Rules
# A combinational loop stops the run, and a latch is refused after synthesis below.
set_design_rules -no_loops -same_polarity
set_thread_count [dict get $options threads]
set keep [split [dict get $options keep] ,]
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}

set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[file_list [dict get $options files]]
read_sdc [dict get $options sdc]
if {[dict get $options margin] ne ""} {
  read_sdc [dict get $options margin]
}

# RAM macros
# Every macro stays where the RTL puts it, also one whose outputs nothing reads in the end,
# so that the equivalence check pairs the macros one to one.
set_dont_touch [get_cells -hierarchical -filter "is_macro == true" *]

set synthesize_options [list -removed $out/removed.tsv]
if {[dict get $options stages] ne ""} {
  lappend synthesize_options -stages [dict get $options stages]
}
synthesize {*}$synthesize_options
unset_timing_derate

# Results
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -format end -path_count 200 > $out/endpoints.txt
report_checks -format end -path_count 100000 -slack_max 0 > $out/violators.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
write_netlist $out/netlist.v

# Latches
set latches [all_registers -level_sensitive -cells]
set handle [open $out/latches.txt w]
foreach cell $latches {
  puts $handle [get_full_name $cell]
}
close $handle

# Parts
# Cells are grouped by the kept module that holds them (the name before the first "/").
# Where nothing is kept, registers and macros go by the first level of their name, and
# logic gates, which have made-up names, stay unassigned.
proc part_of {name} {
  if {[regexp {^([^/]+)/} $name -> part]} {
    return $part
  }
  if {[regexp {^([A-Za-z][A-Za-z0-9_]*(\[[0-9]+\])?)\.} $name -> part]} {
    return $part
  }
  return "(unassigned)"
}

proc cell_of_pin {name} {
  return [string range $name 0 [expr {[string last / $name] - 1}]]
}

set parts [dict create]
proc count {part field amount} {
  upvar parts parts
  if {![dict exists $parts $part $field]} {
    dict set parts $part $field 0
  }
  dict set parts $part $field [expr {[dict get $parts $part $field] + $amount}]
}

set macro_handle [open $out/macros.tsv w]
puts $macro_handle "instance\tmacro\tarea"
foreach cell [get_cells -hierarchical *] {
  set name [get_full_name $cell]
  set part [part_of $name]
  set area [get_property $cell area]
  count $part cells 1
  count $part area $area
  if {[get_property $cell is_macro]} {
    count $part macros 1
    count $part macro_area $area
    puts $macro_handle "$name\t[get_property $cell ref_name]\t$area"
  }
}
close $macro_handle
set handle [open $out/registers.txt w]
foreach cell [all_registers -edge_triggered -cells] {
  if {[get_property $cell is_macro]} {
    continue
  }
  set name [get_full_name $cell]
  count [part_of $name] registers 1
  puts $handle $name
}
close $handle

set ends {}
foreach pin [all_registers -data_pins] {
  lappend ends $pin
}
foreach cell [get_cells -hierarchical -filter "is_macro == true" *] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend ends $pin
  }
}
foreach pin [all_outputs] {
  lappend ends $pin
}
foreach pin $ends {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set part [expr {[get_property $pin is_port] ? "(ports)" : [part_of [cell_of_pin $name]]}]
  if {![dict exists $parts $part worst_slack] || $slack < [dict get $parts $part worst_slack]} {
    dict set parts $part worst_slack $slack
    dict set parts $part worst_end $name
    dict set parts $part worst_object $pin
  }
}

# One line a part, and the worst path of each
set handle [open $out/parts.tsv w]
puts $handle "part\tcells\tregisters\tarea\tmacros\tmacro_area\tworst_slack\tworst_end"
set path_file $out/part_paths.txt
file delete $path_file
foreach part [lsort [dict keys $parts]] {
  set row [list $part]
  foreach field {cells registers area macros macro_area worst_slack worst_end} {
    if {[dict exists $parts $part $field]} {
      set value [dict get $parts $part $field]
      if {$field in {area macro_area worst_slack}} {
        set value [format %.1f $value]
      }
    } else {
      set value -
    }
    lappend row $value
  }
  puts $handle [join $row \t]
  if {[dict exists $parts $part worst_object]} {
    report_checks -to [dict get $parts $part worst_object] >> $path_file
  }
}
close $handle

if {[llength $latches] > 0} {
  puts stderr "synth.tcl: [llength $latches] latches inferred, listed in $out/latches.txt"
  exit 1
}
