# signoff.tcl: sign-off check of a routed block, run by make pnr after the flow (any block).
#
# Run with openroad in the flow's environment (make pnr does it through the flow's own "run"
# target), or standalone with these variables set:
#   RESULTS_DIR     the flow's results: 6_final.odb, 6_final.sdc, 6_final.spef
#   REPORTS_DIR     the flow's reports: 5_route_drc.rpt, the detailed router's violation report
#   SLOW_LIB_FILES  Liberty files of the slow corner (1.08 V, 125 C)
#   FAST_LIB_FILES  Liberty files of the fast corner (1.32 V, -40 C)
#
# Checks, each printed on a "SIGNOFF" line:
#   - timing set-up: every port has its delay, no unclocked register, no unconstrained endpoint,
#     no combinational loop (check_setup), and every driver with a load is annotated from the
#     SPEF;
#   - worst setup and worst hold slack at the slow and at the fast corner, propagated clock,
#     SPEF parasitics (one extraction, used at both corners): none may be negative;
#   - signal nets with two or more pins and no routed wire: none allowed;
#   - the router's DRC report: no violation.
# Reported, not checked (not among the sign-off criteria): max slew and capacitance violation
# counts, and the router's DRC checker run again on the final layout (see there). Not read:
# max fanout (see below).
# Exits 1 on any failed check, and on a missing file, a value that cannot be read or parsed,
# or a timing figure with no constrained path behind it. Prints "SIGNOFF: PASS" only when
# every check above ran and passed.

set failures {}

proc signoff_fail {what} {
  global failures
  lappend failures $what
  puts "SIGNOFF: FAIL $what"
}

# A missing input ends the check at once.
proc signoff_abort {what} {
  puts "SIGNOFF: FAIL $what"
  puts "SIGNOFF: FAIL (check could not run to the end)"
  exit 1
}

proc signoff_env {name} {
  if { ![info exists ::env($name)] || [string trim $::env($name)] eq "" } {
    signoff_abort "environment variable $name is not set"
  }
  return [string trim $::env($name)]
}

proc signoff_file {path} {
  if { ![file isfile $path] || ![file readable $path] } {
    signoff_abort "file not found: $path"
  }
  return $path
}

# Runs a reporting command and returns what it printed.
proc signoff_capture {script} {
  sta::redirect_string_begin
  set code [catch {uplevel 1 $script} result]
  set text [sta::redirect_string_end]
  if { $code } {
    signoff_abort "command failed: $script: $result"
  }
  return $text
}

set results_dir [signoff_env RESULTS_DIR]
set reports_dir [signoff_env REPORTS_DIR]
set odb_file [signoff_file [file join $results_dir 6_final.odb]]
set sdc_file [signoff_file [file join $results_dir 6_final.sdc]]
set spef_file [signoff_file [file join $results_dir 6_final.spef]]
set drc_file [signoff_file [file join $reports_dir 5_route_drc.rpt]]
set corners {slow fast}
set corner_libs(slow) [signoff_env SLOW_LIB_FILES]
set corner_libs(fast) [signoff_env FAST_LIB_FILES]

# ---------------------------------------------------------------- design and timing set-up
if { [catch {
  define_corners {*}$corners
  foreach corner $corners {
    foreach lib $corner_libs($corner) {
      read_liberty -corner $corner [signoff_file $lib]
    }
  }
  read_db $odb_file
  read_sdc $sdc_file
  set_propagated_clock [all_clocks]
  foreach corner $corners {
    read_spef -corner $corner $spef_file
  }
} err] } {
  signoff_abort "reading the design: $err"
}
set block [ord::get_db_block]
if { $block eq "NULL" } {
  signoff_abort "no block in $odb_file"
}
puts "SIGNOFF: design [$block getName], [llength [$block getInsts]] instances,\
  [llength [$block getNets]] nets"

foreach clock [all_clocks] {
  puts [format "SIGNOFF: clock %s period %.3f ns (6_final.sdc)" [get_name $clock] \
    [get_property $clock period]]
}

# Port delays, clocks, endpoints and loops.
set setup_text [signoff_capture {set setup_ok [check_setup -verbose]}]
if { $setup_ok } {
  puts "SIGNOFF: check_setup clean (port delays, clocks, endpoints, loops)"
} else {
  foreach line [split [string trim $setup_text] "\n"] {
    puts "SIGNOFF:   $line"
  }
  signoff_fail "check_setup reports a constraint problem"
}

# SPEF annotation: every driver that drives a load must have its parasitics (one SPEF, read for
# both corners). A driver with no load has no wire to extract: the clock tree's dummy loads
# (clkload*) are such cells; they are counted apart.
set annot [signoff_capture {report_parasitic_annotation -report_unannotated}]
set unannotated {}
set partial {}
set unloaded 0
set section ""
foreach line [split $annot "\n"] {
  if { [regexp {^Found ([0-9]+) unannotated drivers} $line -> unannotated] } {
    set section unannotated
  } elseif { [regexp {^Found ([0-9]+) partially unannotated drivers} $line -> partial] } {
    set section partial
  } elseif { [string trim $line] eq "" } {
    continue
  } elseif { $section eq "unannotated"
    && [regexp {^\s+(\S+)/(\S+)$} $line -> inst_name pin_name] } {
    set inst [$block findInst $inst_name]
    if { $inst eq "NULL" || [set iterm [$inst findITerm $pin_name]] eq "NULL" } {
      signoff_abort "unannotated driver $inst_name/$pin_name not found in the design"
    }
    set net [$iterm getNet]
    if { $net eq "NULL"
      || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      incr unannotated -1
      incr unloaded
    }
  } elseif { $section eq "partial" && [regexp {^\s+\S+$} $line] } {
    continue
  } else {
    signoff_abort "unparsed line of report_parasitic_annotation: $line"
  }
}
if { $unannotated eq "" || $partial eq "" } {
  signoff_abort "could not read report_parasitic_annotation: [string trim $annot]"
}
puts "SIGNOFF: SPEF unannotated drivers $unannotated, partially annotated $partial\
  (drivers with no load, not counted: $unloaded)"
if { $unannotated != 0 || $partial != 0 } {
  signoff_fail "$unannotated unannotated and $partial partially annotated drivers in the SPEF"
}

# ---------------------------------------------------------------- slack
set setup_paths [llength [find_timing_paths -path_delay max -group_path_count 1]]
set hold_paths [llength [find_timing_paths -path_delay min -group_path_count 1]]
if { $setup_paths == 0 || $hold_paths == 0 } {
  signoff_abort "no constrained timing path ($setup_paths setup, $hold_paths hold)"
}
foreach corner $corners {
  foreach {kind flag} {setup -max hold -min} {
    if { [catch {worst_slack -corner $corner $flag} slack] } {
      signoff_abort "worst $kind slack at the $corner corner: $slack"
    }
    if { ![string is double -strict $slack] || abs($slack) > 1e6 } {
      signoff_abort "worst $kind slack at the $corner corner is not a number of a path: $slack"
    }
    puts [format "SIGNOFF: worst %-5s slack %-4s %+.3f ns" $kind $corner $slack]
    if { $slack < 0 } {
      signoff_fail [format "negative %s slack at the %s corner (%+.3f ns)" $kind $corner $slack]
    }
  }
}

# Reported only: electrical limit violations of the libraries, over all corners. The fanout
# count is not read: sta::max_fanout_violation_count crashes in this OpenROAD build.
puts "SIGNOFF: max slew violations [sta::max_slew_violation_count],\
  max capacitance violations [sta::max_capacitance_violation_count] (reported, not checked)"

# ---------------------------------------------------------------- routing
set unrouted {}
set signal_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} || [$net isSpecial] } {
    continue
  }
  incr signal_nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts "SIGNOFF: unrouted signal nets [llength $unrouted] of $signal_nets"
if { [llength $unrouted] != 0 } {
  puts "SIGNOFF:   first unrouted: [lrange $unrouted 0 9]"
  signoff_fail "[llength $unrouted] signal nets without a routed wire"
}
# The database's own verdict must agree with the count.
set routed_db [design_is_routed]
if { $routed_db != ([llength $unrouted] == 0) } {
  signoff_fail "design_is_routed says $routed_db, against [llength $unrouted] unrouted nets"
}

# ---------------------------------------------------------------- DRC
# The router's report: "violation type: <rule>" and under it tab-indented "srcs:" and
# "bbox =" lines, one group per violation; a clean layout leaves the file empty.
proc signoff_count_drc {path} {
  set fh [open $path r]
  set count 0
  set number 0
  while { [gets $fh line] >= 0 } {
    incr number
    if { [string trim $line] eq "" } {
      continue
    } elseif { [regexp {^violation type: } $line] } {
      incr count
    } elseif { ![regexp {^\s+(srcs:|bbox = |congestion information:|comment:)} $line] } {
      close $fh
      signoff_abort "unparsed line $number of $path: $line"
    }
  }
  close $fh
  return $count
}

set route_drc [signoff_count_drc $drc_file]
puts "SIGNOFF: router DRC violations $route_drc (5_route_drc.rpt)"
if { $route_drc != 0 } {
  signoff_fail "$route_drc DRC violations in the router's report"
}

# Reported only: the router's checker run again on the final layout (after fill). On a layout
# with a 6.0 ns clock it flagged two Metal2 spacing markers that the router's own report and
# the kit's KLayout deck did not, so its count is printed and does not decide the verdict.
set recheck_file [file join $reports_dir 7_signoff_drc.rpt]
file delete -force $recheck_file
if { [catch {drt::check_drc -output_file $recheck_file} err] } {
  signoff_abort "router DRC check of the final layout: $err"
}
set final_drc [signoff_count_drc [signoff_file $recheck_file]]
puts "SIGNOFF: router's checker on 6_final.odb: $final_drc markers (reported, not checked)"

# ---------------------------------------------------------------- verdict
if { [llength $failures] != 0 } {
  puts "SIGNOFF: FAIL ([llength $failures] failed checks)"
  exit 1
}
puts "SIGNOFF: PASS"
exit 0
