# akb_rc_inflight: order, loss and duplication, count, abandon marks, zero
# slots and the full check, unbounded (PDR) at depths 2, 4 and 8
[tasks]
depth2
depth4
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -DAKB_NO_SVA -I include akb_rc_pkg.sv akb_rc_inflight.sv rc_inflight_fv.sv --top rc_inflight_fv -G DEPTH=2
depth4: read_slang -DAKB_NO_SVA -I include akb_rc_pkg.sv akb_rc_inflight.sv rc_inflight_fv.sv --top rc_inflight_fv -G DEPTH=4
depth8: read_slang -DAKB_NO_SVA -I include akb_rc_pkg.sv akb_rc_inflight.sv rc_inflight_fv.sv --top rc_inflight_fv -G DEPTH=8
prep -top rc_inflight_fv

[files]
include/akb_assert.svh ../../rtl/include/akb_assert.svh
include/akb_rc_tables.svh ../../rtl/include/akb_rc_tables.svh
../../rtl/rc/akb_rc_pkg.sv
../../rtl/rc/akb_rc_inflight.sv
rc_inflight_fv.sv
