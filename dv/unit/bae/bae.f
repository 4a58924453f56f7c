+incdir+../../../rtl/include
+incdir+../../../formal/include
../../../rtl/akb_pkg.sv
../../../rtl/akb_cabac_bae_pkg.sv
../../../rtl/akb_cabac_bae_core.sv
../../../rtl/akb_cabac_bae_out.sv
../../../rtl/akb_cabac_bae.sv
../../../formal/bae/bae_ref.sv
../../../formal/bae/bae_core_check.sv
../../../formal/bae/bae_out_check.sv
../../../formal/bae/bae_core_bind.sv
../../../formal/bae/bae_out_bind.sv
tb_cabac_bae.sv
