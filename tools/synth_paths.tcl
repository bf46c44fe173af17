# Paths behind the synthesis estimate of one unit, with the settings of make synth.
# gatesyn tools/synth_paths.tcl TOP FILES_LIST [PATHS]
# FILES_LIST holds the flattened sources of rtl/yf_top.f, one a line (dv/flist.py).
set top [lindex $argv 0]
set list_file [lindex $argv 1]
set path_count [expr {[llength $argv] > 2 ? [lindex $argv 2] : 4}]

set handle [open $list_file]
set files [split [string trim [read $handle]] "\n"]
close $handle

# LIBRARIES
# Standard cells first, because the first library sets the time unit.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [lsort [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz]]
lappend libs $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro {fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64} {
  lappend libs $lib_dir/$macro.lib
}
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set_design_rules -same_polarity
set_reset_inputs i_rst_n
read_rtl -top $top -define SYNTHESIS=1 {*}$files
read_sdc [file dirname [info script]]/../syn/yf_top.sdc
synthesize

# REPORTS
report_results
report_estimate -path_count [expr {min($path_count, 4)}]
