# ARGUMENTS
# Words are key=value. lib, filelist, param, define and dont_use may repeat.
set libs {}
set filelists {}
set params {}
set defines {}
set dont_use {}
set threads 1
set mem_max_bits 4096
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set key [string range $word 0 [expr {$split_at - 1}]]
  set value [string range $word [expr {$split_at + 1}] end]
  switch -- $key {
    top      { set top $value }
    out      { set out $value }
    sdc      { set sdc $value }
    threads  { set threads $value }
    mem_max_bits { set mem_max_bits $value }
    lib      { lappend libs $value }
    filelist { lappend filelists $value }
    param    { lappend params $value }
    define   { lappend defines $value }
    dont_use { lappend dont_use $value }
    default  { error "synth.tcl: unknown key '$key'" }
  }
}
foreach name {top out sdc} {
  if {![info exists $name]} {
    error "synth.tcl: $name= is required"
  }
}

# FILE LISTS
# Only the forms the project's lists use are read: -F and -f, -G parameters, +define+ and plain
# files. Anything else stops the run so that a list never loses a file without notice.
proc expand_list {path relative sources_var params_var defines_var} {
  upvar $sources_var sources $params_var list_params $defines_var list_defines
  set base [expr {$relative ? [file dirname [file normalize $path]] : [pwd]}]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      if {[info exists pending]} {
        set nested [file join $base $word]
        expand_list $nested [expr {$pending eq "-F"}] sources list_params list_defines
        unset pending
      } elseif {$word eq "-F" || $word eq "-f"} {
        set pending $word
      } elseif {[string match -G* $word]} {
        lappend list_params [string range $word 2 end]
      } elseif {[string match +define+* $word]} {
        foreach name [split [string range $word 8 end] +] {
          if {$name ne ""} {
            lappend list_defines $name
          }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "synth.tcl: $path: option '$word' is not handled"
      } else {
        lappend sources [file normalize [file join $base $word]]
      }
    }
  }
}

set sources {}
foreach list_file $filelists {
  expand_list $list_file 1 sources params defines
}

# LIBRARIES
# The standard cell libraries must come first, because the first file read sets the time unit.
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set_thread_count $threads

# DESIGN
set read_args [list -top $top -ignore_assertions]
foreach param $params {
  lappend read_args -parameter $param
}
foreach define $defines {
  lappend read_args -define $define
}
read_rtl {*}$read_args $sources

set_memory_limit $mem_max_bits
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# SYNTHESIS
file mkdir $out
synthesize -stages $out/stages
write_netlist $out/netlist.v
write_reference -findings $out/reference.found $out/reference.v

# REPORTS
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_checks -path_count 20 > $out/setup_paths.txt
report_checks -path_count 200 -format end > $out/setup_ends.txt
report_estimate > $out/estimate.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
