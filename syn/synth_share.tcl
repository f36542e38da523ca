# MODULE KEY
# Private names carry a design-wide counter, so they are renumbered in order
# of use before two modules are compared.
proc share_module_key { module } {
  set text [tee -q -s result.string dump $module]
  set text [regsub {^\s*autoidx [0-9]+\n} $text ""]
  set text [regsub {\nmodule [^\n]*\n} $text "\nmodule\n"]
  set numbers [dict create]
  set key ""
  set last 0
  foreach range [regexp -all -indices -inline {\$[0-9]+} $text] {
    lassign $range first end
    set number [string range $text [expr { $first + 1 }] $end]
    if { ![dict exists $numbers $number] } {
      dict set numbers $number [dict size $numbers]
    }
    append key [string range $text $last [expr { $first - 1 }]] "\$#" [dict get $numbers $number]
    set last [expr { $end + 1 }]
  }
  append key [string range $text $last end]
  return $key
}

proc share_base_name { module } {
  set index [string first "\$" $module]
  if { $index < 0 } {
    return $module
  }
  return [string range $module 0 [expr { $index - 1 }]]
}

# MERGE PASSES
# The slang frontend gives every instance a module of its own, so identical
# instances would each go through ABC. Equal modules are merged into one, and
# the passes repeat until the parents of merged modules stop merging.
set share_top $::env(DESIGN_NAME)
set share_serial [dict create]
set share_merged 0
set share_pass 0
while { 1 } {
  incr share_pass
  set groups [dict create]
  foreach module [tee -q -s result.string select -list-mod *] {
    if { $module eq $share_top } {
      continue
    }
    dict lappend groups [share_module_key $module] $module
  }

  set merged_this_pass 0
  dict for {key members} $groups {
    if { [llength $members] < 2 } {
      continue
    }
    set base [share_base_name [lindex $members 0]]
    dict incr share_serial $base
    set shared "${base}\$shared[dict get $share_serial $base]"
    copy [lindex $members 0] $shared
    foreach member $members {
      chtype -map $member $shared
      delete $member
    }
    incr merged_this_pass [expr { [llength $members] - 1 }]
  }
  puts "Module sharing pass $share_pass merged $merged_this_pass modules"
  incr share_merged $merged_this_pass
  if { $merged_this_pass == 0 } {
    break
  }
}

hierarchy -check -top $share_top
puts "Module sharing merged $share_merged modules in [expr { $share_pass - 1 }] passes"
