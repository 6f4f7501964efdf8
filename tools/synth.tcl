# gatesyn script for one synthesis run, called from tools/synth.mk
#
# Words are name=value pairs; libs, macro_libs, lefs, dont_use, includes,
# defines, resets and units hold lists. units pairs each unit module with its
# instance path in the top ("kpd_scl=u_scl"); an empty path stands for a
# unit that is itself the top. memory_bits, if given, raises the largest
# memory that is built from registers.

foreach word $argv {
  set split [string first = $word]
  if {$split < 0} {
    error "synth.tcl: word without a value: $word"
  }
  set arg([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach name {top out filelist sdc libs macro_libs lefs dont_use includes defines resets threads units} {
  if {![info exists arg($name)]} {
    error "synth.tcl: missing $name="
  }
}

# sources
set sources {}
set list_file [open $arg(filelist)]
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

# libraries, standard cells first so that they set the units
set_thread_count $arg(threads)
if {[info exists arg(memory_bits)]} {
  set_memory_limit $arg(memory_bits)
}
set_design_rules -same_polarity
read_liberty -dont_use $arg(dont_use) $arg(libs)
read_liberty $arg(macro_libs)
read_lef $arg(lefs)

set read_options [list -top $arg(top)]
foreach dir $arg(includes) {
  lappend read_options -include $dir
}
foreach define $arg(defines) {
  lappend read_options -define $define
}
read_rtl {*}$read_options $sources
set_reset_inputs $arg(resets)
read_sdc $arg(sdc)

synthesize
write_netlist $arg(out)/netlist.v

# Reports go to standard output, each behind a marker line that
# tools/synth_report.py splits on.
proc section {name} {
  puts "#### $name"
}

section results
report_results

section usage
report_cell_usage

section worst
report_checks -path_count 1

section endpoints
report_checks -path_count 200 -format end

# Worst path into each unit: its registers and macro pins
set endpoints [all_registers -cells]
foreach pair $arg(units) {
  lassign [split $pair =] unit instance
  if {$instance eq ""} {
    set selected $endpoints
  } else {
    set selected {}
    foreach cell $endpoints {
      if {[string match "$instance.*" [get_full_name $cell]]} {
        lappend selected $cell
      }
    }
  }
  section "unit $unit $instance [llength $selected]"
  if {[llength $selected] > 0} {
    report_checks -to $selected -path_count 1
    section "unit_failing $unit"
    report_checks -to $selected -slack_max 0 -path_count 100000 -format end
  }
}

section end
