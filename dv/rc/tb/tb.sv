// Top-level testbench of akb_rc
`timescale 1ns / 1ps

module tb #(
  parameter int unsigned NUM_STREAMS      = 256,
  parameter int unsigned SLICES_IN_FLIGHT = 32
);
  import akb_rc_tb_pkg::*;

  // 2 ns clock; the checks count cycles, not time
  logic clk = 1'b0;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  akb_rc_tb_if ports (.clk(clk));

  // Power-on reset. The reset falls at 1 ns, in a time step of its own and
  // two nanoseconds before the first rising clock edge, so that every
  // simulator orders the asynchronous reset ahead of the first sample.
  // Every flop starts at zero in a two-state build, so the block's
  // synchronized reset would never fall and flops that reset to one would
  // stay unreset. There the reset is held high for three edges first, to
  // fill the synchronizer with ones, and every check waits for checks_on.
  // The block's own assertions are off until then as well.
  initial begin
    ports.checks_on = 1'b0;
    ports.rst_n = 1'b1;
`ifdef VERILATOR
    $assertoff(0, dut);
    repeat (3) @(posedge clk);
`endif
    #1 ports.rst_n = 1'b0;
    ports.checks_on = 1'b1;
`ifdef VERILATOR
    $asserton(0, dut);
`endif
  end

  initial ports.cycle = 0;
  always @(posedge clk) ports.cycle <= ports.cycle + 1;

  // A synthesized netlist has no parameters left. It is built at the
  // default size, so only cases with the default build parameters can run.
`ifdef AKB_GATE
  akb_rc dut (
`else
  akb_rc #(
    .NUM_STREAMS     (NUM_STREAMS),
    .SLICES_IN_FLIGHT(SLICES_IN_FLIGHT)
  ) dut (
`endif
    .clk_i             (clk),
    .rst_ni            (ports.rst_n),
    .req_axis_tdata_i  (ports.req_tdata),
    .req_axis_tvalid_i (ports.req_tvalid),
    .req_axis_tready_o (ports.req_tready),
    .sqp_axis_tdata_o  (ports.sqp_tdata),
    .sqp_axis_tvalid_o (ports.sqp_tvalid),
    .sqp_axis_tready_i (ports.sqp_tready),
    .act_axis_tdata_i  (ports.act_tdata),
    .act_axis_tlast_i  (ports.act_tlast),
    .act_axis_tvalid_i (ports.act_tvalid),
    .act_axis_tready_o (ports.act_tready),
    .mbqp_axis_tdata_o (ports.mbqp_tdata),
    .mbqp_axis_tlast_o (ports.mbqp_tlast),
    .mbqp_axis_tvalid_o(ports.mbqp_tvalid),
    .mbqp_axis_tready_i(ports.mbqp_tready),
    .stat_axis_tdata_i (ports.stat_tdata),
    .stat_axis_tvalid_i(ports.stat_tvalid),
    .stat_axis_tready_o(ports.stat_tready),
    .rpt_axis_tdata_o  (ports.rpt_tdata),
    .rpt_axis_tvalid_o (ports.rpt_tvalid),
    .rpt_axis_tready_i (ports.rpt_tready),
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

  akb_rc_tb_sva sva (
    .clk_i        (clk),
    .rst_ni       (ports.rst_n),
    .checks_on_i  (ports.checks_on),
    .sqp_tdata_i  (ports.sqp_tdata),
    .sqp_tvalid_i (ports.sqp_tvalid),
    .sqp_tready_i (ports.sqp_tready),
    .mbqp_tdata_i (ports.mbqp_tdata),
    .mbqp_tlast_i (ports.mbqp_tlast),
    .mbqp_tvalid_i(ports.mbqp_tvalid),
    .mbqp_tready_i(ports.mbqp_tready),
    .rpt_tdata_i  (ports.rpt_tdata),
    .rpt_tvalid_i (ports.rpt_tvalid),
    .rpt_tready_i (ports.rpt_tready),
    .req_tready_i (ports.req_tready),
    .act_tready_i (ports.act_tready),
    .stat_tready_i(ports.stat_tready),
    .pready_i     (ports.pready),
    .irq_i        (ports.irq)
  );

  initial begin
    rc_env env;
    env = new(ports, NUM_STREAMS, SLICES_IN_FLIGHT);
    env.run();
  end
endmodule
