# Libraries and sources shared by the full-design and per-unit synthesis scripts

# libraries, macros last because the first file sets the units
proc kd_read_libraries {} {
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  set libs {}
  foreach group {SIMPLE_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
    lappend libs $lib_dir/asap7sc7p5t_$group
  }
  lappend libs $lib_dir/fakeram7_256x32.lib
  read_liberty $libs

  # the platform's own exclusions: fractional drives, scan and clock-gate cells
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  return $libs
}

# Sources from the design file list, following -F to nested lists relative to each list.
proc read_list {path files_var dirs_var} {
  upvar $files_var files
  upvar $dirs_var dirs
  set base [file dirname $path]
  set handle [open $path]
  foreach line [split [read $handle] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [lrange [split $line +] 2 end] {
        if {$dir ne ""} {
          lappend dirs [file normalize [file join $base $dir]]
        }
      }
    } elseif {[string match "-F *" $line] || [string match "-f *" $line]} {
      read_list [file normalize [file join $base [lindex $line 1]]] files dirs
    } else {
      lappend files [file normalize [file join $base $line]]
    }
  }
  close $handle
}

# The design below top, with the RAM wrapper on its macros. Returns the
# read_rtl options and files, for a reference of the same sources.
proc kd_read_design {root top resets} {
  set files {}
  set dirs {}
  read_list $root/rtl/kd_otne.f files dirs

  set options [list -top $top -define KD_RAM_MACROS]
  foreach dir $dirs {
    lappend options -include $dir
  }
  read_rtl {*}$options $files
  set_reset_inputs $resets

  # The RAM wrapper keeps arrays of up to 32 words in flops, and the security
  # delay line (16 x 438) is over the default limit of 4096 bits.
  set_memory_limit 16384

  # registers keep the polarity of the source, for the equivalence check
  set_design_rules -same_polarity
  return [list $options $files]
}
