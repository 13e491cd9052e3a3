# ============================================================================
# file_list.tcl : reads a .f file list for synthesis
# ============================================================================

# Returns {sources include_dirs} of a file list, skipping blank and comment
# lines
proc read_file_list {file_list} {
  set sources {}
  set includes {}
  set handle [open $file_list]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } else {
      lappend sources $line
    }
  }
  return [list $sources $includes]
}
