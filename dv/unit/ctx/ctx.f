+incdir+../../../rtl/include
../../../rtl/akb_pkg.sv
../../../rtl/akb_cabac_ctx.sv
