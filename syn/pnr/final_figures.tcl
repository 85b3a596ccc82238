# Slack by corner, and nets left without wires, for the unit report
set figures $::env(REPORTS_DIR)/6_figures.rpt

proc figures_mark {file text} {
  set out [open $file a]
  puts $out $text
  close $out
}

close [open $figures w]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    figures_mark $figures "worst $check $corner"
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1 >> $figures
    figures_mark $figures "failing $check $corner"
    report_checks -path_delay $delay -corner $corner -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 >> $figures
  }
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
figures_mark $figures "unrouted nets $unrouted"
