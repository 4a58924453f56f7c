# Constraints from the clock tree on. The reset tree was built by the repair
# after global placement, so recovery and removal are timed like any other
# path, and the port delays count from the clock at a register of the unit.
unset_path_exceptions -to [all_registers -async_pins]
set ::port_reference [lindex [get_pins -hierarchical */CLK] 0]
read_sdc [file join [file dirname [info script]] constraints.sdc]
