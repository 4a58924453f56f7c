# gatesyn script for one unit before layout
# Words: OUT_DIR TOP FILELIST SDC THREADS LIBS PARAMS, the last two as lists

lassign $argv out_dir top filelist sdc threads libs params
source [file join [file dirname [info script]] read_list.tcl]

foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Registers keep their written polarity for the equivalence check. The unit
# is built flat, as the layout sees it.
set_design_rules -same_polarity
set_thread_count $threads

set sources [read_file_list $filelist]
foreach param $params {
  read_rtl -parameter $param
}
read_rtl -top $top {*}$sources
read_sdc $sdc

# The stages guide the equivalence check of the routed netlist.
synthesize -stages $out_dir/stages

report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/worst_paths.txt

write_netlist -flat $out_dir/$top.v
