# read_file_list FILE: the source paths of a file list, without blank lines and comments.
proc read_file_list {file_list} {
  set sources {}
  set list [open $file_list r]
  foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend sources $line
  }
  close $list
  return $sources
}
