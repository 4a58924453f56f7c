+incdir+include
rc/akb_rc_pkg.sv
prim/akb_rst_sync.sv
prim/akb_fifo.sv
prim/akb_ram_sp.sv
rc/akb_rc_log2.sv
rc/akb_rc_exp2.sv
rc/akb_rc_inflight.sv
rc/akb_rc_regs.sv
rc/akb_rc_req.sv
rc/akb_rc_div.sv
rc/akb_rc_ctx_math.sv
rc/akb_rc_ctx_pkg.sv
rc/akb_rc_ctx_plan.sv
rc/akb_rc_ctx_comp.sv
rc/akb_rc_ctx_engine.sv
rc/akb_rc_ctx.sv
rc/akb_rc_bu_snap.sv
rc/akb_rc_bu.sv
rc/akb_rc_aq.sv
rc/akb_rc_fb.sv
rc/akb_rc.sv
