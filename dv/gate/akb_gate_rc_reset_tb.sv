// Reset of the akb_rc netlist from an unknown state
`timescale 1ns / 1ps

module akb_gate_rc_reset_tb;

  localparam int unsigned PowerCycles = 4;
  localparam int unsigned ResetCycles = 6;
  localparam int unsigned RunCycles = 64;
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegErr = 12'h010;
  localparam logic [11:0] RegParams = 12'h01C;
  localparam logic [11:0] RegUnmapped = 12'h0FC;
  localparam logic [31:0] IdValue = 32'h414B5243;
  localparam logic [31:0] StatusIdle = 32'h0000_0003;
  localparam logic [31:0] ParamsValue = 32'h0020_0100;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic          rst_n;
  logic  [127:0] req_tdata;
  logic          req_tvalid;
  logic          req_tready;
  logic  [127:0] sqp_tdata;
  logic          sqp_tvalid;
  logic          sqp_tready;
  logic  [ 31:0] act_tdata;
  logic          act_tlast;
  logic          act_tvalid;
  logic          act_tready;
  logic  [ 63:0] mbqp_tdata;
  logic          mbqp_tlast;
  logic          mbqp_tvalid;
  logic          mbqp_tready;
  logic  [ 63:0] stat_tdata;
  logic          stat_tvalid;
  logic          stat_tready;
  logic  [255:0] rpt_tdata;
  logic          rpt_tvalid;
  logic          rpt_tready;
  logic  [ 11:0] paddr;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic  [ 31:0] pwdata;
  logic  [  3:0] pstrb;
  logic  [  2:0] pprot;
  logic  [ 31:0] prdata;
  logic          pready;
  logic          pslverr;
  logic          irq;

  int            errors = 0;
  int            checks = 0;
  string         phase = "power-up";

  akb_rc dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_axis_tdata_i  (req_tdata),
      .req_axis_tvalid_i (req_tvalid),
      .req_axis_tready_o (req_tready),
      .sqp_axis_tdata_o  (sqp_tdata),
      .sqp_axis_tvalid_o (sqp_tvalid),
      .sqp_axis_tready_i (sqp_tready),
      .act_axis_tdata_i  (act_tdata),
      .act_axis_tlast_i  (act_tlast),
      .act_axis_tvalid_i (act_tvalid),
      .act_axis_tready_o (act_tready),
      .mbqp_axis_tdata_o (mbqp_tdata),
      .mbqp_axis_tlast_o (mbqp_tlast),
      .mbqp_axis_tvalid_o(mbqp_tvalid),
      .mbqp_axis_tready_i(mbqp_tready),
      .stat_axis_tdata_i (stat_tdata),
      .stat_axis_tvalid_i(stat_tvalid),
      .stat_axis_tready_o(stat_tready),
      .rpt_axis_tdata_o  (rpt_tdata),
      .rpt_axis_tvalid_o (rpt_tvalid),
      .rpt_axis_tready_i (rpt_tready),
      .paddr_i           (paddr),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq)
  );

  function automatic void fail(string text);
    errors++;
    $error("gate reset at %0t (%s): %s", $time, phase, text);
  endfunction

  // Every control output. mbqp_axis_tlast_o is held in the output queue
  // beside the QP, whose storage has no reset, so it is only checked on a
  // valid beat.
  function automatic void check_known();
    checks++;
    if ($isunknown(req_tready)) fail("req_axis_tready_o is unknown");
    if ($isunknown(sqp_tvalid)) fail("sqp_axis_tvalid_o is unknown");
    if ($isunknown(act_tready)) fail("act_axis_tready_o is unknown");
    if ($isunknown(mbqp_tvalid)) fail("mbqp_axis_tvalid_o is unknown");
    if ($isunknown(stat_tready)) fail("stat_axis_tready_o is unknown");
    if ($isunknown(rpt_tvalid)) fail("rpt_axis_tvalid_o is unknown");
    if ($isunknown(pready)) fail("pready_o is unknown");
    if ($isunknown(pslverr)) fail("pslverr_o is unknown");
    if ($isunknown(irq)) fail("irq_o is unknown");
    if (mbqp_tvalid === 1'b1 && $isunknown(mbqp_tlast))
      fail("mbqp_axis_tlast_o is unknown on a valid beat");
  endfunction

  // No beat may come out of an idle block, enabled or not.
  function automatic void check_idle(logic enabled);
    check_known();
    if (sqp_tvalid !== 1'b0) fail("sqp_axis_tvalid_o is high with no request");
    if (mbqp_tvalid !== 1'b0) fail("mbqp_axis_tvalid_o is high with no activity");
    if (rpt_tvalid !== 1'b0) fail("rpt_axis_tvalid_o is high with no record");
    if (irq !== 1'b0) fail("irq_o is high with no error");
    if (!enabled && {req_tready, act_tready, stat_tready} !== 3'b000)
      fail($sformatf(
           "an input is ready while CTRL.ENABLE is clear (req %b, act %b, stat %b)",
           req_tready,
           act_tready,
           stat_tready
           ));
  endfunction

  function automatic void check_in_reset();
    check_idle(1'b0);
    if (pready !== 1'b0) fail("pready_o is not low in reset");
  endfunction

  // APB access of an ordinary register, which completes in its access phase
  task automatic apb_access(logic write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    #0.1;
    check_known();
    if (pready !== 1'b1) fail($sformatf("pready_o is %b in the access phase", pready));
    if (!write && $isunknown(prdata))
      fail($sformatf("prdata_o %h is unknown at 0x%03h", prdata, addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] data;
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (data !== value || error !== 1'b0)
      fail($sformatf("%s reads %h with pslverr %b, expected %h", name, data, error, value));
  endtask

  initial begin
    logic [31:0] data;
    logic error;

    // idle inputs; the design itself starts unknown
    rst_n       = 1'b1;
    req_tdata   = '0;
    req_tvalid  = 1'b0;
    sqp_tready  = 1'b1;
    act_tdata   = '0;
    act_tlast   = 1'b0;
    act_tvalid  = 1'b0;
    mbqp_tready = 1'b1;
    stat_tdata  = '0;
    stat_tvalid = 1'b0;
    rpt_tready  = 1'b1;
    paddr       = '0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    repeat (PowerCycles) @(posedge clk);

    // asynchronous assertion away from the clock edge
    #0.3 rst_n = 1'b0;
    phase = "reset";
    #0.2 check_in_reset();
    repeat (ResetCycles) begin
      @(negedge clk);
      check_in_reset();
    end

    // The internal reset ends on the second rising edge after the release.
    @(negedge clk);
    rst_n = 1'b1;
    phase = "release";
    @(negedge clk);
    check_in_reset();

    phase = "after reset";
    repeat (RunCycles) begin
      @(negedge clk);
      check_idle(1'b0);
    end
    if (pready !== 1'b1) fail("pready_o is not high after reset");

    expect_read(RegId, IdValue, "ID");
    expect_read(RegParams, ParamsValue, "PARAMS");
    expect_read(RegStatus, StatusIdle, "STATUS");
    expect_read(RegErr, '0, "ERR");
    expect_read(RegCtrl, '0, "CTRL");
    apb_access(1'b0, RegUnmapped, '0, data, error);
    if (error !== 1'b1) fail($sformatf("unmapped read completes with pslverr %b", error));

    // The inputs open once CTRL.ENABLE is set, and must stay known.
    phase = "enabled";
    apb_access(1'b1, RegCtrl, 32'h1, data, error);
    if (error !== 1'b0) fail($sformatf("CTRL write completes with pslverr %b", error));
    expect_read(RegCtrl, 32'h1, "CTRL");
    repeat (RunCycles) begin
      @(negedge clk);
      check_idle(1'b1);
    end
    if (req_tready !== 1'b1 || stat_tready !== 1'b1)
      fail($sformatf(
           "idle block with CTRL.ENABLE set has req_axis_tready_o %b, stat_axis_tready_o %b",
           req_tready,
           stat_tready
           ));
    expect_read(RegStatus, StatusIdle, "STATUS");
    expect_read(RegErr, '0, "ERR");

    if (errors != 0) $fatal(1, "gate reset: %0d failures in %0d checks", errors, checks);
    $display("gate reset: %0d checks passed", checks);
    $finish;
  end

  initial begin
    #10000;
    $fatal(1, "gate reset: time-out");
  end

endmodule
