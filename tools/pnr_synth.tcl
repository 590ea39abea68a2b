# the synthesis script, with the inner stages kept for the equivalence checker
set stages_dir [lindex $argv end]
set argv [lrange $argv 0 end-1]
file mkdir $stages_dir

rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::stages_dir
}

source [file join [file dirname [info script]] synth.tcl]
