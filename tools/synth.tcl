# synthesis of mth_top at the slow corner; words: variant max_bins out_dir threads [max_code_log2]
lassign $argv variant max_bins out_dir threads code_log2
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
file mkdir $out_dir

set libs [concat \
  [glob $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz] \
  [glob $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz] \
  [glob $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz] \
  [glob $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib.gz] \
  [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]]
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
               fakeram_256x128 fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46} {
  lappend libs $lib_dir/$macro.lib
}
set_design_rules -same_polarity
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

set sources {}
set list [open rtl/mth.f]
foreach line [split [read $list] "\n"] {
  if {[string trim $line] ne ""} { lappend sources [string trim $line] }
}
close $list
# units stay apart so that each one's cell area can be reported
set_keep_hierarchy -across {mth_regs mth_timebase mth_ddc mth_timing mth_carrier mth_derot mth_golay mth_laser
                            mth_pair mth_phase mth_unwrap mth_dma}
set parameters [list -parameter VARIANT=$variant -parameter MAX_BINS=$max_bins]
if {$code_log2 ne ""} { lappend parameters -parameter MAX_CODE_LOG2=$code_log2 }
read_rtl -top mth_top {*}$parameters $sources
read_sdc syn/mth.sdc
set_thread_count $threads

# stages and reference for the equivalence check
synthesize -stages $out_dir/stages
write_verilog $out_dir/mth_top.v
write_reference -findings $out_dir/ref_findings.txt $out_dir/ref.v
report_design_area > $out_dir/area.txt
stat > $out_dir/stat.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 5 > $out_dir/timing.txt
report_wns > $out_dir/wns.txt
report_estimate -path_count 10 > $out_dir/estimate.txt
report_checks -format end -slack_max 0 -group_path_count 100000 > $out_dir/violators.txt
report_checks -path_delay min -path_count 5 > $out_dir/hold.txt
