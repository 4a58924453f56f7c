// Port rules of akb_rc: held beats and quiet outputs in reset
module akb_rc_tb_sva (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         checks_on_i,
  input logic [127:0] sqp_tdata_i,
  input logic         sqp_tvalid_i,
  input logic         sqp_tready_i,
  input logic [63:0]  mbqp_tdata_i,
  input logic         mbqp_tlast_i,
  input logic         mbqp_tvalid_i,
  input logic         mbqp_tready_i,
  input logic [255:0] rpt_tdata_i,
  input logic         rpt_tvalid_i,
  input logic         rpt_tready_i,
  input logic         req_tready_i,
  input logic         act_tready_i,
  input logic         stat_tready_i,
  input logic         pready_i,
  input logic         irq_i
);

  // a beat is held until it moves
  a_sqp_held: assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_i)
    sqp_tvalid_i && !sqp_tready_i |=> sqp_tvalid_i && $stable(sqp_tdata_i))
    else $error("sqp beat changed before it moved");
  a_mbqp_held: assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_i)
    mbqp_tvalid_i && !mbqp_tready_i |=> mbqp_tvalid_i && $stable(mbqp_tdata_i) && $stable(mbqp_tlast_i))
    else $error("mbqp beat changed before it moved");
  a_rpt_held: assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_i)
    rpt_tvalid_i && !rpt_tready_i |=> rpt_tvalid_i && $stable(rpt_tdata_i))
    else $error("report beat changed before it moved");

  // nothing moves while the reset input is low
  a_reset_quiet: assert property (@(posedge clk_i) disable iff (!checks_on_i)
    !rst_ni |-> !sqp_tvalid_i && !mbqp_tvalid_i && !rpt_tvalid_i && !req_tready_i && !act_tready_i
      && !stat_tready_i && !pready_i && !irq_i)
    else $error("a port is active in reset");

  // no unknown handshake signal out of reset
  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_i)
    !$isunknown({sqp_tvalid_i, mbqp_tvalid_i, rpt_tvalid_i, req_tready_i, act_tready_i, stat_tready_i, pready_i, irq_i}))
    else $error("unknown value on a handshake signal");
endmodule
