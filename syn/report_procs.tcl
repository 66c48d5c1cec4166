# Report helpers shared by the synthesis and layout reports

proc section { file title } {
  set fh [open $file a]
  puts $fh "\n== $title"
  close $fh
}

proc line { file text } {
  set fh [open $file a]
  puts $fh $text
  close $fh
}

proc ps { seconds } {
  return [sta::format_time $seconds 1]
}
