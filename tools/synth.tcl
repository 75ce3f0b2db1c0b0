# gatesyn script: the top or one design unit against the slow corner of SG13G2

# Command-line words, key=value; params is a list of Name=Value, stages a folder for eqcheck,
# groups a file of named path groups
array set opt {
  top      dor_dcls_top
  filelist rtl/dor_large.f
  out      build/synth/large/dor_dcls_top
  sdc      syn/dor_dcls_top.sdc
  params   {}
  stages   {}
  groups   {}
  threads  4
}
foreach word $argv {
  if {![regexp {^([a-z]+)=(.*)$} $word -> key value] || ![info exists opt($key)]} {
    puts stderr "synth.tcl: unknown word '$word'"
    exit 2
  }
  set opt($key) $value
}

# Kit files
set kit $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner slow_1p08V_125C
set macros {RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_1P_4096x8_c3_bm_bist}

# Standard cells first, since the first library sets the units
read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_${corner}.lib
foreach macro $macros {
  read_liberty $kit/sg13g2_sram/lib/${macro}_${corner}.lib
}
read_lef $kit/sg13g2_stdcell/lef/sg13g2_tech.lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $kit/sg13g2_sram/lef/${macro}.lef
}

# Cells that the platform keeps out of the layout
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO} -per_port
set_thread_count $opt(threads)

# File list: sources, -f, -I and +define+ as the simulator reads them
proc read_list {path} {
  global sources includes defines
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+define\+(.+)$} $word -> names]} {
        foreach name [split $names +] {
          if {$name ne ""} { lappend defines $name }
        }
      } elseif {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
        foreach dir [split $dirs +] {
          if {$dir ne ""} { lappend includes $dir }
        }
      } elseif {[regexp {^-I(.+)$} $word -> dir]} {
        lappend includes $dir
      } elseif {$word eq "-f" || $word eq "-F"} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        read_list $word
      } else {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set defines {}
read_list $opt(filelist)

set rtl_args [list -top $opt(top)]
foreach dir $includes { lappend rtl_args -include $dir }
foreach name $defines { lappend rtl_args -define $name }
foreach param $opt(params) { lappend rtl_args -parameter $param }
read_rtl {*}$rtl_args {*}$sources

read_sdc $opt(sdc)

# Build
file mkdir $opt(out)
set build_args {}
if {$opt(stages) ne ""} {
  file delete -force $opt(stages)
  lappend build_args -stages $opt(stages)
}
synthesize {*}$build_args

# Results
write_netlist $opt(out)/netlist.v
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/cells.txt
report_memories > $opt(out)/memories.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_checks -path_count 10 > $opt(out)/timing.rpt
report_checks -path_count 200 -format end > $opt(out)/endpoints.txt

# Named path groups, one a line: name, start patterns (* for every start), end patterns. A
# pattern that matches no port or cell stops the run, so a renamed block cannot drop a group.
proc group_objects {patterns} {
  set objects {}
  foreach pattern $patterns {
    set found [concat [get_ports -quiet $pattern] [get_cells -quiet $pattern]]
    if {[llength $found] == 0} {
      error "path group pattern '$pattern' matches nothing"
    }
    set objects [concat $objects $found]
  }
  return $objects
}

set groups {}
file delete $opt(out)/groups.txt
if {$opt(groups) ne ""} {
  set handle [open $opt(groups) r]
  foreach line [split [read $handle] "\n"] {
    regsub {#.*$} $line {} line
    if {[llength $line] == 0} {
      continue
    }
    if {[llength $line] != 3} {
      error "path group line '$line' is not name, starts, ends"
    }
    lassign $line name starts ends
    set range {}
    if {$starts ne "*"} {
      lappend range -from [group_objects $starts]
    }
    lappend range -to [group_objects $ends]
    set out [open $opt(out)/groups.txt a]
    puts $out "Group $name"
    close $out
    report_checks {*}$range -path_count 1 >> $opt(out)/groups.txt
    lappend groups $name
  }
  close $handle
}

# Summary: one line per path with its start, end, slack and cell count
set handle [open $opt(out)/timing.rpt r]
set report [read $handle]
close $handle
set paths {}
foreach line [split $report "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
    set depth -1
  } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
  } elseif {[string match {* -> *} $line]} {
    incr depth
  } elseif {[string match {*slack (*} $line]} {
    lappend paths [list $start $end $slack $depth]
  }
}

set group_paths {}
if {[file exists $opt(out)/groups.txt]} {
  set handle [open $opt(out)/groups.txt r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^Group (\S+)} $line -> group]} {
    } elseif {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      set depth -1
    } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
    } elseif {[string match {* -> *} $line]} {
      incr depth
    } elseif {[string match {*slack (*} $line]} {
      lappend group_paths [list $group $start $end $slack $depth]
    }
  }
  close $handle
}

set results {}
set handle [open $opt(out)/results.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^(cells|registers|area|worst slack|total negative slack) (\S+)$} $line -> key value]} {
    dict set results $key $value
  }
}
close $handle

# Latest paths by the estimate of the layout, four of each kind
set estimated {}
set handle [open $opt(out)/estimate.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> start end slack]} {
    lappend estimated [list $start $end $slack]
  }
}
close $handle

set handle [open $opt(out)/summary.txt w]
puts $handle "top $opt(top)"
puts $handle "filelist $opt(filelist)"
puts $handle "params {$opt(params)}"
foreach key {cells registers area {worst slack} {total negative slack}} {
  if {[dict exists $results $key]} {
    puts $handle "$key [dict get $results $key]"
  }
}
puts $handle "worst paths of the netlist, ideal clock and fan-out wires (start, end, slack, cells)"
foreach path $paths {
  puts $handle "  [join $path { }]"
}
puts $handle "latest paths by the layout estimate (start, end, slack)"
foreach path $estimated {
  puts $handle "  [join $path { }]"
}
if {[llength $groups] > 0} {
  puts $handle "worst path of each group, ideal clock and fan-out wires (group, start, end, slack, cells)"
  foreach group $groups {
    set paths [lsearch -all -inline -index 0 $group_paths $group]
    if {[llength $paths] == 0} {
      set paths [list [list $group - - none -]]
    }
    foreach path $paths {
      puts $handle "  [join $path { }]"
    }
  }
}
close $handle
