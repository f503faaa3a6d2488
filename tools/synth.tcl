# Synthesis and timing reports

# Read the options from the command line words
set top ""
set out_dir ""
set sdc ""
set threads 1
set path_count 10
set libs {}
set dont_use {}
set incdirs {}
set filelists {}
set params {}
set units {}
set keep {}
set stages_dir ""

set index 0
while {$index < [llength $argv]} {
  set key [lindex $argv $index]
  set value [lindex $argv [expr {$index + 1}]]
  switch -- $key {
    -top { set top $value }
    -out { set out_dir $value }
    -sdc { set sdc $value }
    -threads { set threads $value }
    -paths { set path_count $value }
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -incdir { lappend incdirs $value }
    -filelist { lappend filelists $value }
    -param { lappend params $value }
    -unit { lappend units $value }
    -keep { lappend keep $value }
    -stages { set stages_dir $value }
    default { error "synth.tcl: unknown option $key" }
  }
  incr index 2
}

foreach required {top out_dir sdc} {
  if {[set $required] eq ""} { error "synth.tcl: -[string map {_dir {}} $required] is missing" }
}

# Expand a file list, following -F lists relative to their own folder
proc read_filelist {list_file sources_var incdirs_var} {
  upvar $sources_var sources
  upvar $incdirs_var include_dirs
  set folder [file dirname $list_file]
  set channel [open $list_file r]
  set words {}
  while {[gets $channel line] >= 0} {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line { lappend words $word }
  }
  close $channel

  set position 0
  while {$position < [llength $words]} {
    set word [lindex $words $position]
    if {$word eq "-F" || $word eq "-f"} {
      incr position
      read_filelist [file join $folder [lindex $words $position]] sources include_dirs
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend include_dirs [file join $folder $dir] }
      }
    } else {
      lappend sources [file join $folder $word]
    }
    incr position
  }
}

set sources {}
foreach list_file $filelists { read_filelist $list_file sources incdirs }
puts "synth.tcl: $top from [llength $sources] files, [llength $params] parameters"

# Libraries, the first of which sets the time unit
set_thread_count $threads
foreach lib $libs { read_liberty $lib }
if {[llength $dont_use] > 0} { set_dont_use -quiet $dont_use }

# Kept module boundaries, with their ports as written
if {[llength $keep] > 0} { set_keep_hierarchy -ports {*}$keep }

# Sources and design rules
set rtl_options [list -top $top]
foreach dir $incdirs { lappend rtl_options -include $dir }
foreach param $params { lappend rtl_options -parameter $param }
read_rtl {*}$rtl_options $sources
set_design_rules -same_polarity

read_sdc $sdc
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# Reports for the timing summary
file mkdir $out_dir
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count $path_count > $out_dir/paths.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.txt
report_tns > $out_dir/tns.txt
report_cell_usage > $out_dir/cells.txt

# Worst paths into and out of each named instance
proc note_line {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

set units_file $out_dir/units.txt
file delete $units_file
foreach unit $units {
  set cells [get_cells -quiet $unit.*]
  if {[llength $cells] == 0} { error "synth.tcl: no cells under instance $unit" }
  note_line $units_file "# $unit: worst endpoints inside"
  report_checks -to $cells -path_count 5 -format end >> $units_file
  note_line $units_file "# $unit: worst endpoints fed from it"
  report_checks -from $cells -path_count 5 -format end >> $units_file
  note_line $units_file "# $unit: worst path inside"
  report_checks -to $cells -path_count 1 >> $units_file
}
write_netlist $out_dir/$top.v
puts "synth.tcl: reports written to $out_dir"
