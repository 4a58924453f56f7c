# akb_rc_fb: record accounting, job positions, done counts and settled, with
# 2 streams and 2 or 4 slices in flight, unbounded by 2-induction
[tasks]
slices2
slices4
cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
slices2: read_slang -DAKB_NO_SVA -I include akb_rc_pkg.sv akb_fifo.sv akb_ram_sp.sv akb_rc_fb.sv rc_fb_fv.sv rc_fb_check.sv rc_fb_queue_check.sv rc_fb_bind.sv --top rc_fb_fv -G SLICES_IN_FLIGHT=2
slices4: read_slang -DAKB_NO_SVA -I include akb_rc_pkg.sv akb_fifo.sv akb_ram_sp.sv akb_rc_fb.sv rc_fb_fv.sv rc_fb_check.sv rc_fb_queue_check.sv rc_fb_bind.sv --top rc_fb_fv -G SLICES_IN_FLIGHT=4
cover: read_slang -DAKB_NO_SVA -I include akb_rc_pkg.sv akb_fifo.sv akb_ram_sp.sv akb_rc_fb.sv rc_fb_fv.sv rc_fb_check.sv rc_fb_queue_check.sv rc_fb_bind.sv --top rc_fb_fv -G SLICES_IN_FLIGHT=2
prep -flatten -top rc_fb_fv

[files]
include/akb_assert.svh ../../rtl/include/akb_assert.svh
include/akb_rc_tables.svh ../../rtl/include/akb_rc_tables.svh
../../rtl/rc/akb_rc_pkg.sv
../../rtl/prim/akb_fifo.sv
../../rtl/prim/akb_ram_sp.sv
../../rtl/rc/akb_rc_fb.sv
rc_fb_fv.sv
rc_fb_check.sv
rc_fb_queue_check.sv
rc_fb_bind.sv
