# Instances of the modules in ZVJ_CUT directly below the top leave this run,
# because runs of their own lay them out. Their ports become ports of the top,
# named after the instance, except the clock and the reset. A path through a
# cut instance is then timed in pieces against the SDC's port budget, never
# end to end.
set top $::env(DESIGN_NAME)
set cut_cells {}
set drop_wiring 0
set merge_fanout [expr {"fanout" in $::env(ZVJ_CUT)}]
set sources {}
set copies {}
foreach module $::env(ZVJ_CUT) {
  if {$module eq "wiring"} {
    set drop_wiring 1
    continue
  }
  if {$module eq "fanout"} {
    continue
  }
  set cells [tee -q -s result.string select -list "$top/t:$module" "$top/t:$module\$*"]
  if {[string trim $cells] eq ""} {
    error "ZVJ_CUT: no instance of $module in $top"
  }
  foreach path [split [string trim $cells] "\n"] {
    # Brackets and dots of generate blocks stay out of the port names
    set cell [string range $path [string length "$top/"] end]
    set name cut_[regsub -all {[^A-Za-z0-9]+} $cell _]
    yosys cd $top
    yosys rename $cell $name
    yosys cd ..

    # Connections as written, so that equal text is the same signal
    set lines {}
    if {$merge_fanout} {
      set lines [split [tee -q -s result.string dump "$top/$name"] "\n"]
    }
    foreach line $lines {
      if {![regexp {^\s*connect \\(\S+) (.+)$} $line -> port signal]} {
        continue
      }
      if {$port in {i_clk i_rst_n} || [regexp {^[0-9]} $signal]} {
        continue
      }
      if {[dict exists $sources $signal]} {
        lappend copies ${name}_$port
      } else {
        dict set sources $signal ${name}_$port
      }
    }

    expose -evert -sep _ "$top/$name"
    foreach port {i_clk i_rst_n} {
      if {[tee -q -s result.string select -list "$top/w:${name}_$port"] ne ""} {
        delete -port "$top/w:${name}_$port"
      }
    }
    lappend cut_cells "$cell as $name"
  }
}
puts "ZVJ_CUT: [join $cut_cells {, }]"

# FANOUT
# "fanout" in the cut list gives a signal that feeds several cut instances a
# single output port. The copies to the other instances are wires of the
# parent, and 35 copies of a wide bus would not fit on any die edge.
if {$merge_fanout} {
  set merged 0
  foreach port $copies {
    if {[tee -q -s result.string select -list "$top/o:$port"] ne ""} {
      delete -port "$top/w:$port"
      incr merged
    }
  }
  opt_clean $top
  puts "ZVJ_CUT: fanout left out with $merged output ports"
}

# WIRING
# "wiring" in the cut list also removes every connection without a cell at
# the top, because it is a wire of the parent and would otherwise take a pair
# of feedthrough pins. An output port stays whole if a cell drives any bit.
if {$drop_wiring} {
  opt_clean -purge $top
  insbuf $top
  set feed [list "$top/i:*" %co1 "$top/t:\$_BUF_" %i]
  set fed [tee -q -s result.string select -list {*}$feed %co1 "$top/o:*" %i]
  set driven [split [string trim [tee -q -s result.string select -list "$top/c:*" {*}$feed %d %co1 "$top/o:*" %i]] "\n"]
  set outputs 0
  foreach port [split [string trim $fed] "\n"] {
    set wire "$top/w:[file tail $port]"
    set readers [tee -q -s result.string select -list $wire %co1 "$top/c:*" %i]
    if {$port in $driven || [string trim $readers] ne ""} {
      continue
    }
    delete $wire %ci1 "$top/t:\$_BUF_" %i
    delete -port $wire
    incr outputs
  }

  set read [split [string trim [tee -q -s result.string select -list "$top/c:*" %ci1 "$top/i:*" %i]] "\n"]
  set inputs 0
  foreach port [split [string trim [tee -q -s result.string select -list "$top/i:*"]] "\n"] {
    if {$port ni $read} {
      delete -port "$top/w:[file tail $port]"
      incr inputs
    }
  }
  opt_clean $top
  puts "ZVJ_CUT: wiring left out with $outputs output and $inputs input ports"
}
