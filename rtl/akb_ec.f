+incdir+include
akb_pkg.sv
akb_ingress_pkg.sv
akb_cavlc_pkg.sv
akb_cabac_bin_pkg.sv
akb_cabac_res_pkg.sv
akb_cabac_bae_pkg.sv
akb_assembler_pkg.sv
akb_hdr_writer_pkg.sv
prim/akb_rst_sync.sv
prim/akb_fifo.sv
prim/akb_ram_sp.sv
akb_release_join.sv
akb_neighbor.sv
akb_ingress_mb_decode.sv
akb_ingress_desc_check.sv
akb_ingress_entry_check.sv
akb_ingress_beat_stats.sv
akb_ingress_slice.sv
akb_ingress_edges.sv
akb_ingress_emit.sv
akb_ingress_classify.sv
akb_ingress_check.sv
akb_ingress.sv
akb_mb_store.sv
akb_hdr_writer_eg.sv
akb_hdr_writer_mb.sv
akb_hdr_writer_pack.sv
akb_hdr_writer_pcm.sv
akb_hdr_writer_plan.sv
akb_hdr_writer_field.sv
akb_hdr_writer.sv
akb_cavlc_stats.sv
akb_cavlc_scan.sv
akb_cavlc_coder.sv
akb_cavlc_pack.sv
akb_cavlc.sv
akb_cabac_res_cbf.sv
akb_cabac_res_gen.sv
akb_cabac_res_level.sv
akb_cabac_res_queue.sv
akb_cabac_res.sv
akb_cabac_bin_lit.sv
akb_cabac_bin_seq.sv
akb_cabac_bin_expand.sv
akb_cabac_bin_queue.sv
akb_cabac_bin.sv
akb_cabac_ctx.sv
akb_cabac_bae_core.sv
akb_cabac_bae_out.sv
akb_cabac_bae.sv
akb_res_router.sv
akb_ep.sv
akb_assembler_front.sv
akb_assembler_discard.sv
akb_assembler_pad.sv
akb_assembler_pack.sv
akb_assembler.sv
akb_regs.sv
akb_ec.sv
