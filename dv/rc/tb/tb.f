akb_rc_tb_if.sv
akb_rc_tb_pkg.sv
akb_rc_tb_sva.sv
tb.sv
