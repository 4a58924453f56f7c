# File list reader shared by the gatesyn scripts

# +incdir+ lines and sources, relative to the list; returns the sources
proc read_file_list {filelist} {
  set list_dir [file dirname $filelist]
  set channel [open $filelist]
  set sources {}
  foreach line [split [read $channel] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match //* $line]} {
      continue
    }
    if {[string match +incdir+* $line]} {
      read_rtl -include [file join $list_dir [string range $line 8 end]]
    } elseif {[string match -* $line] || [string match +* $line]} {
      error "file list $filelist: option not handled here: $line"
    } else {
      lappend sources [file join $list_dir $line]
    }
  }
  close $channel
  return $sources
}
