// Top-level testbench of akb_ec
`timescale 1ns / 1ps

module tb #(
  parameter int unsigned MAX_WIDTH_MBS = 512,
  parameter bit          CABAC_EN = 1'b1,
  parameter bit          TRANSFORM_8X8_EN = 1'b1,
  parameter bit          HIGH422_EN = 1'b1
);
  import akb_tb_pkg::*;

  // 2 ns clock; the 480 MHz period does not matter to a cycle-based check
  logic clk = 1'b0;
  always #1 clk = ~clk;

  akb_tb_if ports (.clk(clk));

  initial begin
    ports.cycle = 0;
    ports.released = 0;
    ports.powered = 1'b0;
  end

  always @(posedge clk) begin
    ports.cycle <= ports.cycle + 1;
    ports.powered <= 1'b1;
  end

  always @(posedge clk or negedge ports.rst_n) begin
    if (!ports.rst_n) ports.released <= 0;
    else if (ports.released < 3) ports.released <= ports.released + 1;
  end

  // A synthesized netlist has no parameters left. It is the full build, so
  // only cases with the default build parameters can run on it.
`ifdef AKB_GATE
  akb_ec dut (
`else
  akb_ec #(
    .MAX_WIDTH_MBS   (MAX_WIDTH_MBS),
    .CABAC_EN        (CABAC_EN),
    .TRANSFORM_8X8_EN(TRANSFORM_8X8_EN),
    .HIGH422_EN      (HIGH422_EN)
  ) dut (
`endif
    .clk_i             (clk),
    .rst_ni            (ports.rst_n),
    .s_axis_tdata_i    (ports.s_tdata),
    .s_axis_tvalid_i   (ports.s_tvalid),
    .s_axis_tready_o   (ports.s_tready),
    .s_axis_tlast_i    (ports.s_tlast),
    .m_axis_tdata_o    (ports.m_tdata),
    .m_axis_tkeep_o    (ports.m_tkeep),
    .m_axis_tvalid_o   (ports.m_tvalid),
    .m_axis_tready_i   (ports.m_tready),
    .m_axis_tlast_o    (ports.m_tlast),
    .m_axis_tuser_o    (ports.m_tuser),
    .stat_axis_tdata_o (ports.st_tdata),
    .stat_axis_tvalid_o(ports.st_tvalid),
    .stat_axis_tready_i(ports.st_tready),
    .paddr_i           (ports.paddr),
    .psel_i            (ports.psel),
    .penable_i         (ports.penable),
    .pwrite_i          (ports.pwrite),
    .pwdata_i          (ports.pwdata),
    .pstrb_i           (ports.pstrb),
    .pprot_i           (ports.pprot),
    .prdata_o          (ports.prdata),
    .pready_o          (ports.pready),
    .pslverr_o         (ports.pslverr),
    .irq_o             (ports.irq)
  );

  akb_tb_sva sva (
    .clk_i             (clk),
    .rst_ni            (ports.rst_n),
    .released_i        (ports.released),
    .powered_i         (ports.powered),
    .s_axis_tdata_i    (ports.s_tdata),
    .s_axis_tvalid_i   (ports.s_tvalid),
    .s_axis_tready_o   (ports.s_tready),
    .s_axis_tlast_i    (ports.s_tlast),
    .m_axis_tdata_o    (ports.m_tdata),
    .m_axis_tkeep_o    (ports.m_tkeep),
    .m_axis_tvalid_o   (ports.m_tvalid),
    .m_axis_tready_i   (ports.m_tready),
    .m_axis_tlast_o    (ports.m_tlast),
    .m_axis_tuser_o    (ports.m_tuser),
    .stat_axis_tdata_o (ports.st_tdata),
    .stat_axis_tvalid_o(ports.st_tvalid),
    .stat_axis_tready_i(ports.st_tready),
    .paddr_i           (ports.paddr),
    .psel_i            (ports.psel),
    .penable_i         (ports.penable),
    .pwrite_i          (ports.pwrite),
    .pwdata_i          (ports.pwdata),
    .pstrb_i           (ports.pstrb),
    .prdata_o          (ports.prdata),
    .pready_o          (ports.pready),
    .pslverr_o         (ports.pslverr),
    .irq_o             (ports.irq)
  );

  // The context checker probes the context memory inside the design, which
  // a netlist does not have.
`ifndef AKB_GATE
  if (CABAC_EN) begin : g_ctx_check
    akb_tb_ctx_check ctx_check (
      .clk_i      (clk),
      .rst_ni     (ports.rst_n),
      .bin_valid_i(dut.g_cabac.u_cabac_ctx.bin_valid_i),
      .bin_ready_o(dut.g_cabac.u_cabac_ctx.bin_ready_o),
      .bin_i      (dut.g_cabac.u_cabac_ctx.bin_i),
      .bae_valid_o(dut.g_cabac.u_cabac_ctx.bae_valid_o),
      .bae_ready_i(dut.g_cabac.u_cabac_ctx.bae_ready_i),
      .bae_o      (dut.g_cabac.u_cabac_ctx.bae_o)
    );
  end
`endif

  initial begin
    akb_env env;
    env = new(ports, MAX_WIDTH_MBS, CABAC_EN, TRANSFORM_8X8_EN, HIGH422_EN);
    env.run();
  end
endmodule
