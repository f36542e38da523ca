set work $::env(KFS_LINK_WORK)
set step $::env(KFS_LINK_STEP)
set flop DFFHQNx1_ASAP7_75t_R
set reset_flop DFFASRHQNx1_ASAP7_75t_R

# VARIANTS
# A port flop's clock offset is its depth in buffers less that of the piece's
# reference flop, and its pads are BUFx2 on the data path, as hold repair adds
# them. Every sender variant meets every receiver variant on one link, and the
# joined design repeats all links once per skew chain on the receiver's clock.
proc variants {offsets pad_counts} {
  set variants {}
  foreach offset $offsets {
    foreach pads $pad_counts {
      lappend variants [list $offset $pads]
    }
  }
  return $variants
}
set send_variants [variants {-1 0 1} {0 1 2}]
set receive_variants [variants {-1 0 3} {0 1 2 3 4 5 6}]
# Receiver clock skew, from none to just past the budget at BC
set skew_chains {{} {INVx1 INVx1} BUFx2 {BUFx2 BUFx2} {BUFx4 INVx1 INVx1} {BUFx3 BUFx4}}

# Link S-1p0/R+3p4 runs from a sender flop one buffer shallower than its
# reference with no pad to a receiver flop three buffers deeper behind four pads.
# Every pair runs into D, and again from an async reset flop, as the reset
# synchronizer drives rst_n, into RESETN and into SETN of an async reset flop,
# the pins that rst_n drives in the synthesized units (S-1p0/R+3p4/SETN).
set pairs {}
foreach send $send_variants {
  foreach receive $receive_variants {
    lappend pairs [format "S%+dp%d/R%+dp%d" {*}$send {*}$receive]
  }
}
set links $pairs
set pins [lrepeat [llength $pairs] D]
foreach pin {RESETN SETN} {
  foreach pair $pairs {
    lappend links $pair/$pin
    lappend pins $pin
  }
}
set resets [expr {2 * [llength $pairs]}]

proc pin {link} {
  return [lindex $::pins $link]
}

# NETLIST
proc chain {out prefix from cells} {
  set net $from
  set index 0
  foreach cell $cells {
    puts $out "  wire ${prefix}_$index;"
    puts $out "  ${cell}_ASAP7_75t_R ${prefix}_cell_$index (.A($net), .Y(${prefix}_$index));"
    set net ${prefix}_$index
    incr index
  }
  return $net
}

proc piece {out name direction variants} {
  global flop reset_flop links
  set ports {}
  for {set link 0} {$link < [llength $links]} {incr link} {
    lappend ports link_$link
  }
  puts $out "module $name (clk, [join $ports {, }]);\n  input clk;\n  $direction [join $ports {, }];"
  set root [chain $out root clk BUFx4]

  # The reference flop comes first, so that the constraints pick it
  set reference_clock [chain $out reference_clock $root {BUFx4 BUFx2 BUFx2}]
  puts $out "  wire reference_q;"
  puts $out "  $flop reference (.CLK($reference_clock), .D(reference_q), .QN(reference_q));"

  # One group buffer per pin and offset, so that both pieces load the root
  # alike and every branch drives as many flops as a D link's
  foreach pin {D RESETN SETN} {
    set index 0
    foreach variant $variants {
      lassign $variant offset pads($index)
      if {![info exists group($pin,$offset)]} {
        set group($pin,$offset) [chain $out group_[incr groups] $root BUFx4]
      }
      set branch($pin,$index) [chain $out branch_[incr branches] $group($pin,$offset) \
        [lrepeat [expr {$offset + 2}] BUFx2]]
      incr index
    }
  }

  set receivers [llength $::receive_variants]
  for {set link 0} {$link < [llength $links]} {incr link} {
    set pair [expr {$link % [llength $::pairs]}]
    puts $out "  wire q_$link;"
    if {$direction eq "output"} {
      set index [expr {$pair / $receivers}]
      if {[pin $link] eq "D"} {
        set cell $flop
        set connections ""
      } else {
        set cell $reset_flop
        set connections ", .SETN(1'b1), .RESETN(1'b1)"
      }
      puts $out "  $cell launch_$link (.CLK($branch([pin $link],$index)), .D(q_$link), .QN(q_$link)$connections);"
      puts $out "  assign link_$link = [chain $out pad_$link q_$link [lrepeat $pads($index) BUFx2]];"
    } else {
      set index [expr {$pair % $receivers}]
      set data [chain $out pad_$link link_$link [lrepeat $pads($index) BUFx2]]
      switch [pin $link] {
        D {
          set cell $flop
          set connections ".D($data)"
        }
        RESETN {
          set cell $reset_flop
          set connections ".D(q_$link), .SETN(1'b1), .RESETN($data)"
        }
        SETN {
          set cell $reset_flop
          set connections ".D(q_$link), .SETN($data), .RESETN(1'b1)"
        }
      }
      puts $out "  $cell capture_$link (.CLK($branch([pin $link],$index)), $connections, .QN(q_$link));"
    }
  }
  puts $out "endmodule\n"
}

if {$step eq "netlist"} {
  set out [open $work/link_hold.v w]
  piece $out link_send output $send_variants
  piece $out link_receive input $receive_variants
  puts $out "module link_joined (clk);\n  input clk;"
  set index 0
  foreach cells $skew_chains {
    set clock [chain $out skew_$index clk $cells]
    set connections {}
    for {set link 0} {$link < [llength $links]} {incr link} {
      puts $out "  wire link_${index}_$link;"
      lappend connections ".link_$link\(link_${index}_$link)"
    }
    puts $out "  link_send send_$index (.clk(clk), [join $connections {, }]);"
    puts $out "  link_receive receive_$index (.clk($clock), [join $connections {, }]);"
    incr index
  }
  puts $out "endmodule"
  close $out
  puts "links [llength $links] chains [llength $skew_chains] resets $resets"
  exit
}

# TIMING
foreach lib $::env(KFS_LINK_LIBS) {
  read_liberty $lib
}
read_verilog $work/link_hold.v
link_design link_$step

# Checks of a link, each with the path type that finds it
proc checks {link} {
  if {[pin $link] ne "D"} {
    return {removal min recovery max}
  }
  return {hold min}
}

proc slack {paths} {
  if {[llength $paths] != 1} {
    return none
  }
  return [format "%.2f" [get_property [lindex $paths 0] slack]]
}

# Each piece alone takes the layout constraints as they are
if {$step ne "joined"} {
  source $::env(KFS_LINK_SDC)
  set_propagated_clock [all_clocks]
  puts "reference [get_full_name $reference]"
  if {[info exists link_skew]} {
    puts [format "link_skew %.2f" $link_skew]
  }
  set clock [get_clocks -quiet clk]
  if {[llength $clock] == 1} {
    puts [format "clk_period %.2f" [get_property $clock period]]
  }
  for {set link 0} {$link < [llength $links]} {incr link} {
    if {$step eq "send"} {
      set ends [list -to [get_ports link_$link]]
    } elseif {[pin $link] ne "D"} {
      set ends [list -from [get_ports link_$link] -to [get_pins capture_$link/[pin $link]]]
    } else {
      set ends [list -from [get_ports link_$link]]
    }
    foreach {check type} [checks $link] {
      set paths [find_timing_paths {*}$ends -path_delay $type]
      puts "$step $link [lindex $links $link] $check [slack $paths]"
    }
  }
  exit
}

# The joined design has the clock alone, with the period of the constraint
# file. Skew is taken between the reference flops after the paths are found,
# because a pin arrival before the timing is updated stops sta.
create_clock -name clk -period $::env(KFS_LINK_PERIOD) [get_ports clk]
set_propagated_clock [all_clocks]
lassign $::env(KFS_LINK_REFERENCES) send_reference receive_reference
for {set index 0} {$index < [llength $skew_chains]} {incr index} {
  for {set link 0} {$link < [llength $links]} {incr link} {
    foreach {check type} [checks $link] {
      set paths [find_timing_paths -from [get_pins send_$index/launch_$link/CLK] \
        -to [get_pins receive_$index/capture_$link/[pin $link]] -path_delay $type]
      puts "joined $index $link $check [slack $paths]"
    }
  }
  set early [get_property [get_pins send_$index/$send_reference] arrival_min_rise]
  set late [get_property [get_pins receive_$index/$receive_reference] arrival_min_rise]
  puts [format "skew %d %.2f %s" $index [expr {$late - $early}] [join [lindex $skew_chains $index] +]]
}
