// System testbench: akb_rc choosing the QPs of akb_ec
`timescale 1ns / 1ps

module tb;
  import akb_sys_tb_pkg::*;

  // 2 ns clock, as the checks count cycles and not time
  logic clk = 1'b0;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  logic rst_n;

  akb_rc_tb_if rc_ports (.clk(clk));
  akb_tb_if ec_ports (.clk(clk));

  assign rc_ports.rst_n = rst_n;
  assign ec_ports.rst_n = rst_n;

  // The encoder's statistics go straight to the engine
  assign rc_ports.stat_tdata = ec_ports.st_tdata;
  assign rc_ports.stat_tvalid = ec_ports.st_tvalid;
  assign ec_ports.st_tready = rc_ports.stat_tready;

  // Power-on reset. The reset falls at 1 ns, in a time step of its own and
  // before the first rising edge, so that no asynchronous reset misses it.
  initial begin
    rc_ports.checks_on = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    rc_ports.checks_on = 1'b1;
    repeat (5) @(posedge clk);
    #300ps rst_n = 1'b1;
  end

  // time base of both port bundles
  initial begin
    rc_ports.cycle = 0;
    ec_ports.cycle = 0;
    ec_ports.released = 0;
    ec_ports.powered = 1'b0;
  end

  always @(posedge clk) begin
    rc_ports.cycle   <= rc_ports.cycle + 1;
    ec_ports.cycle   <= ec_ports.cycle + 1;
    ec_ports.powered <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ec_ports.released <= 0;
    else if (ec_ports.released < 3) ec_ports.released <= ec_ports.released + 1;
  end

  akb_rc rc_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_axis_tdata_i  (rc_ports.req_tdata),
      .req_axis_tvalid_i (rc_ports.req_tvalid),
      .req_axis_tready_o (rc_ports.req_tready),
      .sqp_axis_tdata_o  (rc_ports.sqp_tdata),
      .sqp_axis_tvalid_o (rc_ports.sqp_tvalid),
      .sqp_axis_tready_i (rc_ports.sqp_tready),
      .act_axis_tdata_i  (rc_ports.act_tdata),
      .act_axis_tlast_i  (rc_ports.act_tlast),
      .act_axis_tvalid_i (rc_ports.act_tvalid),
      .act_axis_tready_o (rc_ports.act_tready),
      .mbqp_axis_tdata_o (rc_ports.mbqp_tdata),
      .mbqp_axis_tlast_o (rc_ports.mbqp_tlast),
      .mbqp_axis_tvalid_o(rc_ports.mbqp_tvalid),
      .mbqp_axis_tready_i(rc_ports.mbqp_tready),
      .stat_axis_tdata_i (rc_ports.stat_tdata),
      .stat_axis_tvalid_i(rc_ports.stat_tvalid),
      .stat_axis_tready_o(rc_ports.stat_tready),
      .rpt_axis_tdata_o  (rc_ports.rpt_tdata),
      .rpt_axis_tvalid_o (rc_ports.rpt_tvalid),
      .rpt_axis_tready_i (rc_ports.rpt_tready),
      .paddr_i           (rc_ports.paddr),
      .psel_i            (rc_ports.psel),
      .penable_i         (rc_ports.penable),
      .pwrite_i          (rc_ports.pwrite),
      .pwdata_i          (rc_ports.pwdata),
      .pstrb_i           (rc_ports.pstrb),
      .pprot_i           (rc_ports.pprot),
      .prdata_o          (rc_ports.prdata),
      .pready_o          (rc_ports.pready),
      .pslverr_o         (rc_ports.pslverr),
      .irq_o             (rc_ports.irq)
  );

  akb_ec ec_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axis_tdata_i    (ec_ports.s_tdata),
      .s_axis_tvalid_i   (ec_ports.s_tvalid),
      .s_axis_tready_o   (ec_ports.s_tready),
      .s_axis_tlast_i    (ec_ports.s_tlast),
      .m_axis_tdata_o    (ec_ports.m_tdata),
      .m_axis_tkeep_o    (ec_ports.m_tkeep),
      .m_axis_tvalid_o   (ec_ports.m_tvalid),
      .m_axis_tready_i   (ec_ports.m_tready),
      .m_axis_tlast_o    (ec_ports.m_tlast),
      .m_axis_tuser_o    (ec_ports.m_tuser),
      .stat_axis_tdata_o (ec_ports.st_tdata),
      .stat_axis_tvalid_o(ec_ports.st_tvalid),
      .stat_axis_tready_i(ec_ports.st_tready),
      .paddr_i           (ec_ports.paddr),
      .psel_i            (ec_ports.psel),
      .penable_i         (ec_ports.penable),
      .pwrite_i          (ec_ports.pwrite),
      .pwdata_i          (ec_ports.pwdata),
      .pstrb_i           (ec_ports.pstrb),
      .pprot_i           (ec_ports.pprot),
      .prdata_o          (ec_ports.prdata),
      .pready_o          (ec_ports.pready),
      .pslverr_o         (ec_ports.pslverr),
      .irq_o             (ec_ports.irq)
  );

  // port rules of both blocks
  akb_rc_tb_sva rc_sva (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .checks_on_i  (rc_ports.checks_on),
      .sqp_tdata_i  (rc_ports.sqp_tdata),
      .sqp_tvalid_i (rc_ports.sqp_tvalid),
      .sqp_tready_i (rc_ports.sqp_tready),
      .mbqp_tdata_i (rc_ports.mbqp_tdata),
      .mbqp_tlast_i (rc_ports.mbqp_tlast),
      .mbqp_tvalid_i(rc_ports.mbqp_tvalid),
      .mbqp_tready_i(rc_ports.mbqp_tready),
      .rpt_tdata_i  (rc_ports.rpt_tdata),
      .rpt_tvalid_i (rc_ports.rpt_tvalid),
      .rpt_tready_i (rc_ports.rpt_tready),
      .req_tready_i (rc_ports.req_tready),
      .act_tready_i (rc_ports.act_tready),
      .stat_tready_i(rc_ports.stat_tready),
      .pready_i     (rc_ports.pready),
      .irq_i        (rc_ports.irq)
  );

  akb_tb_sva ec_sva (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .released_i        (ec_ports.released),
      .powered_i         (ec_ports.powered),
      .s_axis_tdata_i    (ec_ports.s_tdata),
      .s_axis_tvalid_i   (ec_ports.s_tvalid),
      .s_axis_tready_o   (ec_ports.s_tready),
      .s_axis_tlast_i    (ec_ports.s_tlast),
      .m_axis_tdata_o    (ec_ports.m_tdata),
      .m_axis_tkeep_o    (ec_ports.m_tkeep),
      .m_axis_tvalid_o   (ec_ports.m_tvalid),
      .m_axis_tready_i   (ec_ports.m_tready),
      .m_axis_tlast_o    (ec_ports.m_tlast),
      .m_axis_tuser_o    (ec_ports.m_tuser),
      .stat_axis_tdata_o (ec_ports.st_tdata),
      .stat_axis_tvalid_o(ec_ports.st_tvalid),
      .stat_axis_tready_i(ec_ports.st_tready),
      .paddr_i           (ec_ports.paddr),
      .psel_i            (ec_ports.psel),
      .penable_i         (ec_ports.penable),
      .pwrite_i          (ec_ports.pwrite),
      .pwdata_i          (ec_ports.pwdata),
      .pstrb_i           (ec_ports.pstrb),
      .prdata_o          (ec_ports.prdata),
      .pready_o          (ec_ports.pready),
      .pslverr_o         (ec_ports.pslverr),
      .irq_o             (ec_ports.irq)
  );

  // The encoder runs its default build, which has CABAC
  akb_tb_ctx_check ctx_check (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bin_valid_i(ec_dut.g_cabac.u_cabac_ctx.bin_valid_i),
      .bin_ready_o(ec_dut.g_cabac.u_cabac_ctx.bin_ready_o),
      .bin_i      (ec_dut.g_cabac.u_cabac_ctx.bin_i),
      .bae_valid_o(ec_dut.g_cabac.u_cabac_ctx.bae_valid_o),
      .bae_ready_i(ec_dut.g_cabac.u_cabac_ctx.bae_ready_i),
      .bae_o      (ec_dut.g_cabac.u_cabac_ctx.bae_o)
  );

  initial begin
    sys_bench bench;
    bench = new(rc_ports, ec_ports);
    bench.run();
  end
endmodule
