# =============================================================================
# share_modules.tcl : Point identical module copies at one module
# =============================================================================

# The slang frontend elaborates one module per instance, named
# <module>$<instance path>. Copies whose bodies are equal are mapped onto the
# first of them, so synthesis maps each distinct body once. Leaves are
# compared first, and a parent whose children were merged is compared again
# on the next pass.

proc module_list { pattern } {
  return [lsort -dictionary [split [string trim \
    [tee -q -s result.string select -list-mod $pattern]] "\n"]]
}

# The body without its own name. The frontend's numbered names differ between
# copies, so they are first renamed in the order they were made.
proc module_body { module } {
  yosys rename -enumerate $module
  set text [tee -q -s result.string dump -m $module]
  regsub -all -line {^\s*attribute \\(hdlname|src) .*$} $text {} text
  regsub -line {^\s*module \S+$} $text {} text
  return $text
}

set merged 0
for {set pass 0} {$pass < 16} {incr pass} {
  set bodies [dict create]
  set changed 0
  set families [dict create]
  foreach module [module_list *\$*] {
    dict lappend families [lindex [split $module \$] 0] $module
  }
  foreach module [module_list *\$*] {
    set family [lindex [split $module \$] 0]
    if { [llength [dict get $families $family]] < 2 } {
      continue
    }
    set key "$family\n[module_body $module]"
    if { [dict exists $bodies $key] } {
      chtype -map $module [dict get $bodies $key]
      incr changed
    } else {
      dict set bodies $key $module
    }
  }
  if { $changed == 0 } {
    break
  }
  incr merged $changed
  hierarchy -top $::env(DESIGN_NAME)
}
hierarchy -check -top $::env(DESIGN_NAME)

puts "share_modules: $merged module copies merged, [llength [module_list *\$*]] elaborated modules left"
