# Arithmetic coder against the one-bin coder, unbounded by 1-induction: the
# range and low stages (stages), the resolve stage (items, and its bits in
# bits) and the bit packing (out_shape, and the bit followed through it in
# out_pick0 to out_pick2)
[tasks]
stages
items
bits
out_shape
out_pick0
out_pick1
out_pick2
out_cover

[options]
~out_cover: mode prove
stages: depth 1
items: depth 1
bits: depth 1
out_shape: depth 1
out_pick0: depth 1
out_pick1: depth 1
out_pick2: depth 1
out_cover: mode cover
out_cover: depth 8

[engines]
smtbmc bitwuzla

[script]
stages: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_CORE_STAGES -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_core.sv bae_ref.sv bae_core_check.sv bae_core_bind.sv bae_core_fv.sv --top bae_core_fv
items: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_CORE_ITEMS -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_core.sv bae_ref.sv bae_core_check.sv bae_core_bind.sv bae_core_fv.sv --top bae_core_fv
bits: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_CORE_BITS -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_core.sv bae_ref.sv bae_core_check.sv bae_core_bind.sv bae_core_fv.sv --top bae_core_fv
out_shape: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_OUT_SHAPE -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_out.sv bae_out_check.sv bae_out_bind.sv bae_out_fv.sv --top bae_out_fv
out_pick0: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_OUT_PICK=0 -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_out.sv bae_out_check.sv bae_out_bind.sv bae_out_fv.sv --top bae_out_fv
out_pick1: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_OUT_PICK=1 -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_out.sv bae_out_check.sv bae_out_bind.sv bae_out_fv.sv --top bae_out_fv
out_pick2: read_slang -DAKB_NO_SVA -DFORMAL -DBAE_OUT_PICK=2 -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_out.sv bae_out_check.sv bae_out_bind.sv bae_out_fv.sv --top bae_out_fv
out_cover: read_slang -DAKB_NO_SVA -DFORMAL -I include akb_pkg.sv akb_cabac_bae_pkg.sv akb_cabac_bae_out.sv bae_out_check.sv bae_out_bind.sv bae_out_fv.sv --top bae_out_fv
prep -flatten
items: chformal -remove bae_core_fv/u_core.a_*_f
items: cutpoint bae_core_fv/u_core.low_put bae_core_fv/u_core.low_bit bae_core_fv/u_core.low_count
bits: chformal -remove bae_core_fv/u_core.a_*_f
bits: cutpoint bae_core_fv/u_core.low_put bae_core_fv/u_core.low_bit bae_core_fv/u_core.low_count

[files]
include/akb_assert.svh ../../rtl/include/akb_assert.svh
include/akb_fv.svh ../include/akb_fv.svh
../../rtl/akb_pkg.sv
../../rtl/akb_cabac_bae_pkg.sv
../../rtl/akb_cabac_bae_core.sv
../../rtl/akb_cabac_bae_out.sv
bae_ref.sv
bae_core_check.sv
bae_core_bind.sv
bae_core_fv.sv
bae_out_check.sv
bae_out_bind.sv
bae_out_fv.sv
