# Synthesis of one build at the ASAP7 slow corner, RAMs mapped to macros
#   gatesyn tools/synth.tcl TOP FILELIST OUTDIR [-DNAME..] [-threads N] [-effort E] [-seed S]
#     [-keep MODULE,..]

set threads 2
set effort medium
set seed 0
set keep {}
set positional {}
set defines {HS_MACROS HS_NO_ASSERT}
for {set i 0} {$i < [llength $argv]} {incr i} {
  set word [lindex $argv $i]
  switch -glob -- $word {
    -threads { incr i; set threads [lindex $argv $i] }
    -effort  { incr i; set effort [lindex $argv $i] }
    -seed    { incr i; set seed [lindex $argv $i] }
    -keep    { incr i; set keep [split [lindex $argv $i] ,] }
    -D*      { lappend defines [string range $word 2 end] }
    default  { lappend positional $word }
  }
}
if {[llength $positional] != 3} {
  error "usage: gatesyn tools/synth.tcl TOP FILELIST OUTDIR \[-DNAME..\] \[-threads N\] \[-effort E\] \[-seed S\] \[-keep MODULE,..\]"
}
lassign $positional top filelist outdir
file mkdir $outdir

set platform [file join $env(FLOW_HOME) platforms asap7]
set libdir [file join $platform lib NLDM]
set sdc [file join [file dirname [info script]] .. syn hs_llc.sdc]

# File list
set sources {}
set includes {}
proc read_filelist {path} {
  global sources includes defines
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] { if {$dir ne ""} { lappend includes $dir } }
    } elseif {[string match +define+* $word]} {
      foreach name [lrange [split $word +] 2 end] { if {$name ne ""} { lappend defines $name } }
    } elseif {$word eq "-f" || $word eq "-F"} {
      incr i
      read_filelist [lindex $words $i]
    } else {
      lappend sources $word
    }
  }
}
read_filelist $filelist

# Slow-corner cells first, since the first library sets the time unit (ps);
# the macros have one corner only.
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs [file join $libdir asap7sc7p5t_$group]
}
set macro_libs [lsort [glob [file join $libdir fake*.lib]]]
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef [file join $platform lef asap7_tech_1x_201209.lef] \
  [file join $platform lef asap7sc7p5t_28_R_1x_220121a.lef] \
  {*}[lsort [glob [file join $platform lef fake*.lef]]]
flow_source [file join $platform setRC.tcl]
# Nets that reach four or more register or macro data pins are buffered
# and sized before the reports, as layout would, so that the slack of a
# wide select is not taken from the smallest register driving it bare
set_layout_estimate -figures {pin_trees 4}
set_thread_count $threads

# Kept modules are built where they stand, with the timing of the whole
# design, and keep the ports of the text, so each can be checked alone
if {[llength $keep] > 0} {
  set_keep_hierarchy -in_place {*}$keep
}

# Design
set read_args [list -top $top -ignore_assertions]
foreach dir $includes { lappend read_args -include $dir }
foreach name $defines { lappend read_args -define $name }
read_rtl {*}$read_args {*}$sources
set_reset_inputs rst_ni
read_sdc $sdc

# The same text, seed and effort give the same netlist at any thread count,
# but any edit of the text draws the gates anew, which alone can move a path
# by a few percent of the period. Runs with other seeds on one text show how
# far a figure moves by the draw alone.
synthesize -effort $effort -seed $seed

# Reports
report_results > [file join $outdir results.txt]
set handle [open [file join $outdir results.txt] a]
puts $handle "effort $effort seed $seed threads $threads kept [llength $keep] port share [expr {[info exists env(HS_PORT_SHARE)] ? $env(HS_PORT_SHARE) : {default}}]"
close $handle
report_memories > [file join $outdir memories.txt]
report_cell_usage > [file join $outdir cells.txt]
report_estimate -path_count 4 > [file join $outdir estimate.txt]
report_checks -path_count 20 > [file join $outdir timing.txt]
report_checks -path_count 20 -format end > [file join $outdir endpoints.txt]
set reg_starts [all_registers -clock_pins]
set reg_ends [all_registers -data_pins]
report_checks -path_count 10 -from $reg_starts -to $reg_ends > [file join $outdir timing_reg2reg.txt]
report_checks -path_count 200 -format end -from $reg_starts -to $reg_ends \
  > [file join $outdir endpoints_reg2reg.txt]
write_netlist [file join $outdir $top.v]

# Worst endpoints of each top-level instance (register data pins and macro
# inputs), because the lists above fill up with the worst unit alone. A
# kept module's cells are named through "/", a flattened one's through ".".
set unit_ends {}
set ends [all_registers -data_pins]
foreach pin [get_pins -quiet -hierarchical *u_macro/*_in*] {
  if {[get_property $pin direction] eq "input"} { lappend ends $pin }
}
foreach pin $ends {
  set name [get_full_name $pin]
  set cell [string range $name 0 [expr {[string last / $name] - 1}]]
  if {[regexp {^([^./]+)[./]} $cell -> unit]} {
    dict lappend unit_ends $unit $pin
  }
}
file mkdir [file join $outdir units]
foreach unit [lsort [dict keys $unit_ends]] {
  set file_name [string map {[ _ ] _} $unit]
  report_checks -path_count 40 -format end -from $reg_starts -to [dict get $unit_ends $unit] \
    > [file join $outdir units $file_name.txt]
  report_checks -path_count 3 -from $reg_starts -to [dict get $unit_ends $unit] \
    > [file join $outdir units $file_name.paths.txt]
}
