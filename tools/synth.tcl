# Full-size synthesis of one build, with a flip-flop count by unit

lassign $argv top file_list out_dir sdc flip_flop_budget threads
set liberty_files [lrange $argv 6 end]
if {[llength $liberty_files] == 0} {
  error "no Liberty files given"
}

# File lists
# Only the forms that the build lists use are taken, so that a word that the
# other readers would take differently stops the run instead.
set defines {}
set include_dirs {}
proc read_list {path} {
  global defines include_dirs
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_list $nested]
    } elseif {[regexp {^\+define\+(.+)$} $line -> words]} {
      foreach word [split $words "+"] {
        if {$word ne ""} {
          lappend defines $word
        }
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> words]} {
      foreach word [split $words "+"] {
        if {$word ne ""} {
          lappend include_dirs $word
        }
      }
    } elseif {[regexp {^[^-+\s]\S*$} $line]} {
      lappend files $line
    } else {
      error "$path: cannot read the line '$line'"
    }
  }
  return $files
}
set source_files [read_list $file_list]

# Libraries and design
foreach liberty $liberty_files {
  read_liberty $liberty
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
set_memory_limit 4096

set read_command [list read_rtl -top $top]
foreach define $defines {
  lappend read_command -define $define
}
foreach include_dir $include_dirs {
  lappend read_command -include $include_dir
}
{*}$read_command {*}$source_files

set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# A proof run also keeps the inner stages and writes the reference of the
# same reading, for the equivalence check
if {[info exists ::env(SYNTH_PROOF_DIR)] && $::env(SYNTH_PROOF_DIR) ne ""} {
  set proof_dir $::env(SYNTH_PROOF_DIR)
  synthesize -stages $proof_dir/stages
  write_reference -findings $proof_dir/ref_findings.txt $proof_dir/ref.v
} else {
  synthesize
}
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/netlist.v

# Slow-corner timing, by ideal clocks and wires by fan-out alone
set timing [open $out_dir/timing.txt w]
puts $timing "worst slack [worst_slack -max]"
puts $timing "total negative slack [total_negative_slack -max]"
close $timing
report_checks -path_count 10 -format end >> $out_dir/timing.txt
report_checks -path_count 10 >> $out_dir/timing.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# Flip-flops by unit
# A unit is the first level of the hierarchy below the top (an instance or a
# generate block), and flip-flops of the top itself are listed as the top.
set flip_flops 0
set macros {}
array set unit_flip_flops {}
array set array_bits {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[get_property $cell is_macro]} {
    lappend macros "$name [get_property $cell ref_name]"
    continue
  }
  set dot [string first "." $name]
  set unit [expr {$dot < 0 ? $top : [string range $name 0 [expr {$dot - 1}]]}]
  incr unit_flip_flops($unit)
  incr flip_flops

  # Bits of one variable, whatever its indexes
  regsub {\$.*$} $name {} variable
  regsub {(\[[0-9]+\])+$} $variable {} variable
  incr array_bits($variable)
}

set report [open $out_dir/flip_flops.txt w]
foreach unit [lsort -dictionary [array names unit_flip_flops]] {
  puts $report [format "%-32s %8d" $unit $unit_flip_flops($unit)]
}
puts $report [format "%-32s %8d" total $flip_flops]
puts $report [format "%-32s %8d" budget $flip_flop_budget]
puts $report [format "%-32s %8d" macros [llength $macros]]
close $report

set macro_report [open $out_dir/macros.txt w]
foreach macro [lsort -dictionary $macros] {
  puts $macro_report $macro
}
close $macro_report

# Arrays over the memory limit belong in macros. An array that is reset or
# written as a whole is no memory to synthesis, so its flops are counted here.
set array_limit 4096
set large_arrays {}
foreach variable [lsort -dictionary [array names array_bits]] {
  if {$array_bits($variable) > $array_limit} {
    lappend large_arrays "$variable $array_bits($variable)"
  }
}
set array_report [open $out_dir/flop_arrays.txt w]
foreach variable [lsort -dictionary [array names array_bits]] {
  if {$array_bits($variable) >= 512} {
    puts $array_report [format "%-72s %6d" $variable $array_bits($variable)]
  }
}
close $array_report
foreach entry $large_arrays {
  puts "flip-flops: [lindex $entry 0] holds [lindex $entry 1] bits in flops, over $array_limit"
}

set status 0
if {[llength $large_arrays] > 0} {
  set status 1
}
if {$flip_flops > $flip_flop_budget} {
  puts "flip-flops: $flip_flops, over the budget of $flip_flop_budget"
  set status 1
}
exit $status
