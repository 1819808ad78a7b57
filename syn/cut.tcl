# Cut one unit, or the glue of the top or of a unit, out of the elaborated krn_tm

yosys -import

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

# Turn every instance of the named modules into a black box named after its module and index
proc krn_black_boxes {names} {
  set map [open $::env(KRN_MAP) w]
  foreach name $names {
    set index 0
    foreach module [lsort -dictionary [krn_list -list-mod "${name}\$*"]] {
      set plain ${name}_$index
      yosys rename $module $plain
      chtype -map $module $plain
      blackbox $plain
      puts $map "$plain $name $module"
      incr index
    }
    if {$index == 0} {
      error "the design has no instance of $name"
    }
  }
  close $map
}

read_rtlil $::env(KRN_ELAB)
set unit $::env(KRN_UNIT)

if {$unit ne "krn_tm"} {
  # Keep the first instance of the unit or part. Its struct ports are type parameters that
  # only krn_tm sets, so it is taken from the elaborated top.
  set candidates [lsort -dictionary [krn_list -list-mod "${unit}\$*"]]
  if {[llength $candidates] == 0} {
    error "krn_tm has no instance of $unit"
  }
  set chosen [lindex $candidates 0]
  puts "krn cut: taking $chosen as $unit"
  hierarchy -top $chosen
  yosys rename $chosen $unit
  if {[info exists ::env(KRN_PARTS)] && $::env(KRN_PARTS) ne ""} {
    krn_black_boxes $::env(KRN_PARTS)
  }
  hierarchy -check -top $unit
} else {
  krn_black_boxes $::env(KRN_UNITS)
  hierarchy -check -top krn_tm
}

opt_clean -purge
write_rtlil $::env(KRN_CUT)
