# RAM black boxes of the elaborated krn_tm for make synth

proc krn_list {mode pattern} {
  set names {}
  foreach line [split [tee -q -s result.string select $mode $pattern] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "Warning:*" $line]} {
      lappend names $line
    }
  }
  return $names
}

set max_bits $::env(SYNTH_MEMORY_MAX_BITS)

# Give the RAM wrappers plain names
set index 0
set rams {}
foreach module [lsort [krn_list -list-mod "krn_ram_1r1w\$*"]] {
  set plain krn_ram_wrapper_$index
  yosys rename $module $plain
  chtype -map $module $plain
  lappend rams $plain $module
  incr index
}

# Replace the large ones by one black box per size. The timing model of each black box is
# written later by syn/ram_macro_lib.py.
set report [open $::env(REPORTS_DIR)/krn_ram_macros.txt w]
set macros [dict create]
foreach {plain original} $rams {
  memory_collect $plain
  set memories [krn_list -list "$plain/t:\$mem_v2"]
  if {[llength $memories] != 1} {
    error "$original holds [llength $memories] memories, expected 1"
  }
  set cell [lindex [split [lindex $memories 0] "/"] 1]
  set depth [rtlil::get_param -uint $plain $cell SIZE]
  set width [rtlil::get_param -uint $plain $cell WIDTH]
  set bits [expr {$depth * $width}]
  if {$bits <= $max_bits} {
    puts $report "flops $depth $width $original"
    continue
  }
  set macro krn_ram_macro_${depth}x${width}
  if {[dict exists $macros $macro]} {
    chtype -map $plain $macro
    delete $plain
  } else {
    yosys rename $plain $macro
    chtype -map $plain $macro
    blackbox $macro
    dict set macros $macro 1
  }
  puts $report "macro $depth $width $original"
  puts "krn synth: $original ($depth x $width) is black box $macro"
}
close $report

# Drop the wrappers that are no longer used
hierarchy -top $::env(DESIGN_NAME)
