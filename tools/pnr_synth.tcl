# Synthesis of the layout build as in synth.tcl, keeping the stage files that
# the equivalence check takes as hints
#   gatesyn tools/pnr_synth.tcl TOP FILELIST OUTDIR [options of synth.tcl]

set stages_dir [file join [lindex $argv 2] stages]
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::stages_dir
}
source [file join [file dirname [info script]] synth.tcl]
