# Synthesis of one design at the ASAP7 slow corner with the PDK macros
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR [-G NAME=VALUE ..] [-keep MODULE ..]
#     [-keep_ports MODULE ..] [-blackbox MODULE ..] [-boxes_by_parameters yes] [-stages yes|no]
#     [-buffer_pins N]

lassign $argv top file_list sdc out_dir
set parameters [lrange $argv 4 end]
file mkdir $out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# File list: -F and -f nest, +define+ and +incdir+ apply to all files
proc read_list {path relative} {
  global files defines includes lists
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set base [file dirname $path]
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-([Ff])\s+(\S+)$} $line -> kind name]} {
      set nested [expr {$kind eq "F" ? [file join $base $name] : $name}]
      if {[lsearch -exact $lists [file normalize $nested]] < 0} {
        lappend lists [file normalize $nested]
        read_list $nested [expr {$kind eq "F"}]
      }
    } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split $names +] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split $dirs +] {
        if {$dir ne ""} {
          lappend includes [expr {$relative ? [file join $base $dir] : $dir}]
        }
      }
    } else {
      set name [file normalize [expr {$relative ? [file join $base $line] : $line}]]
      if {[lsearch -exact $files $name] < 0} {
        lappend files $name
      }
    }
  }
}

set files {}
set lists {}
set defines {PTL_PDK_MACROS}
set includes {}
read_list $file_list 1

# Slow corner cells, then the macros, whose time unit differs
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef \
    {*}[lsort [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef]]

set_thread_count [expr {[info exists ::env(NUM_CORES)] ? $::env(NUM_CORES) : 2}]

set options {}
foreach name $defines {
  lappend options -define $name
}
foreach dir $includes {
  lappend options -include $dir
}
set kept {}
set kept_ports {}
set stages yes
set buffer_pins 0
foreach {flag value} $parameters {
  if {$flag eq "-G"} {
    lappend options -parameter $value
  } elseif {$flag eq "-keep"} {
    lappend kept $value
  } elseif {$flag eq "-keep_ports"} {
    lappend kept_ports $value
  } elseif {$flag eq "-blackbox"} {
    lappend options -blackbox $value
  } elseif {$flag eq "-boxes_by_parameters"} {
    lappend options -boxes_by_parameters
  } elseif {$flag eq "-stages"} {
    set stages $value
  } elseif {$flag eq "-buffer_pins"} {
    set buffer_pins $value
  } else {
    error "unknown option $flag"
  }
}

# Units kept as modules so that cells and registers are counted per unit
if {[llength $kept] > 0} {
  set_keep_hierarchy {*}$kept
}

# Units built once for each set of parameters, with the ports of the text.
# Repeated units are then not built place by place, which keeps the memory
# of a whole hub run within reach of a shared machine.
if {[llength $kept_ports] > 0} {
  set_keep_hierarchy -ports {*}$kept_ports
}
# Registers keep their polarity so that equivalence checks pair them
set_design_rules -same_polarity
read_rtl -top $top {*}$options {*}$files
read_sdc $sdc

# Aim at 95 percent of each period, so spare time is kept for layout rather
# than traded for area
set figures {aim 0.952}

# With -buffer_pins N, nets to N or more data pins of registers and macros get
# their buffers here instead of in layout. Only for a look at the timing that
# such nets hide under ideal clocks, since layout builds its own trees.
if {$buffer_pins > 0} {
  lappend figures pin_trees $buffer_pins
}
set_layout_estimate -figures $figures

if {$stages eq "yes"} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

report_results > $out_dir/results.txt
report_checks -path_count 10 -digits 0 > $out_dir/paths.txt
report_checks -path_count 200 -format end -digits 0 > $out_dir/ends.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# Worst path to each clock
close [open $out_dir/clocks.txt w]
foreach clock [get_clocks *] {
  report_checks -to $clock -digits 0 >> $out_dir/clocks.txt
}
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_register_record $out_dir/registers.txt
write_netlist $out_dir/$top.v
