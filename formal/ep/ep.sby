# akb_ep: insertion stages proved unbounded (PDR), realignment bounded at depth 9
[tasks]
insert
align
insert_cover
align_cover

[options]
insert: mode prove
align: mode bmc
align: depth 9
insert_cover: mode cover
insert_cover: depth 10
align_cover: mode cover
align_cover: depth 10

[engines]
insert: abc pdr
align: abc bmc3
insert_cover: smtbmc yices
align_cover: smtbmc yices

[script]
insert: read_slang -DAKB_NO_SVA -I include akb_pkg.sv akb_ep.sv ep_fv.sv ep_insert_check.sv ep_insert_bind.sv --top ep_fv
insert_cover: read_slang -DAKB_NO_SVA -I include akb_pkg.sv akb_ep.sv ep_fv.sv ep_insert_check.sv ep_insert_bind.sv --top ep_fv
align: read_slang -DAKB_NO_SVA -I include akb_pkg.sv akb_ep.sv ep_fv.sv ep_align_check.sv ep_align_bind.sv --top ep_fv
align_cover: read_slang -DAKB_NO_SVA -I include akb_pkg.sv akb_ep.sv ep_fv.sv ep_align_check.sv ep_align_bind.sv --top ep_fv
prep -flatten

[files]
include/akb_assert.svh ../../rtl/include/akb_assert.svh
../../rtl/akb_pkg.sv
../../rtl/akb_ep.sv
ep_fv.sv
ep_insert_check.sv
ep_insert_bind.sv
ep_align_check.sv
ep_align_bind.sv
