+incdir+../../gen
+incdir+../../model
../../tb/akb_tb_if.sv
../../tb/akb_tb_pkg.sv
../../tb/akb_tb_sva.sv
../../tb/akb_tb_ctx_check.sv
../../rc/tb/akb_rc_tb_if.sv
../../rc/tb/akb_rc_tb_pkg.sv
../../rc/tb/akb_rc_tb_sva.sv
akb_sys_tb_pkg.sv
tb.sv
