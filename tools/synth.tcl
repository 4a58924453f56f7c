# gatesyn script behind synth.sh
# Words: OUT_DIR TOP FILELIST SDC THREADS LIBS PARAMS, the last two as lists

lassign $argv out_dir top filelist sdc threads libs params
source [file join [file dirname [info script]] read_list.tcl]

# Standard cells come first, because the first library sets the units.
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Registers keep their written polarity, so that the netlist can be compared
# with the RTL. Every module is kept for the report by unit, and logic is still
# optimised across the module borders.
set_design_rules -same_polarity
set_keep_hierarchy -all -across
set_thread_count $threads

set sources [read_file_list $filelist]

foreach param $params {
  read_rtl -parameter $param
}
read_rtl -top $top {*}$sources
read_sdc $sdc
# Aim at 95% of the period, so the ideal-clock timing keeps some slack too.
set_layout_estimate -figures {aim 0.95}
synthesize

# whole design
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells_by_module.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# worst endpoints, with their full paths
report_checks -path_count 20 -format end > $out_dir/worst_ends.txt
report_checks -path_count 20 > $out_dir/worst_paths.txt

# Critical loops of the encoder, by register name. A '?' stands for the
# separator, which is a dot in flattened levels and a slash at kept module
# borders. Akebia-RC has no single-cycle loop that is planned around.
set loops {}
if {$top eq "akb_ec"} {
  set bae {*u_cabac_bae?u_core?}
  set ctx {*u_cabac_ctx?}
  set loops [list \
    bae_range "${bae}range_q*" "${bae}range_q*" \
    bae_low "${bae}low_q*" "${bae}low_q*" \
    ctx_forward "${ctx}written_state_q*" "${ctx}written_state_q*" \
    ctx_write "${ctx}update_read_q*" "${ctx}ctx_q*" \
    ctx_read "${ctx}ctx_q*" "${ctx}update_read_q*"]
}
foreach {name from to} $loops {
  set starts [get_cells -hierarchical -quiet $from]
  set ends [get_cells -hierarchical -quiet $to]
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    error "loop $name: no register matches $from or $to"
  }
  report_checks -from $starts -to $ends > $out_dir/loop_$name.txt
}

write_netlist -flat -paths $out_dir/$top.v
