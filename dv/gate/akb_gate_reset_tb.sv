// Reset from an unknown state: control outputs known in and after reset
`timescale 1ns / 1ps

module akb_gate_reset_tb;

  localparam int unsigned PowerCycles = 4;
  localparam int unsigned ResetCycles = 6;
  localparam int unsigned RunCycles = 64;
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h018;
  localparam logic [11:0] RegUnmapped = 12'h0FC;
  localparam logic [31:0] IdValue = 32'h414B4543;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic          rst_n;
  logic  [255:0] s_tdata;
  logic          s_tvalid;
  logic          s_tready;
  logic          s_tlast;
  logic  [ 63:0] m_tdata;
  logic  [  7:0] m_tkeep;
  logic          m_tvalid;
  logic          m_tready;
  logic          m_tlast;
  logic  [  9:0] m_tuser;
  logic  [ 63:0] st_tdata;
  logic          st_tvalid;
  logic          st_tready;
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

  akb_ec dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axis_tdata_i    (s_tdata),
      .s_axis_tvalid_i   (s_tvalid),
      .s_axis_tready_o   (s_tready),
      .s_axis_tlast_i    (s_tlast),
      .m_axis_tdata_o    (m_tdata),
      .m_axis_tkeep_o    (m_tkeep),
      .m_axis_tvalid_o   (m_tvalid),
      .m_axis_tready_i   (m_tready),
      .m_axis_tlast_o    (m_tlast),
      .m_axis_tuser_o    (m_tuser),
      .stat_axis_tdata_o (st_tdata),
      .stat_axis_tvalid_o(st_tvalid),
      .stat_axis_tready_i(st_tready),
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

  // every control output, and the sideband of a valid beat
  function automatic void check_known();
    checks++;
    if ($isunknown(s_tready)) fail("s_axis_tready_o is unknown");
    if ($isunknown(m_tvalid)) fail("m_axis_tvalid_o is unknown");
    if ($isunknown(m_tlast)) fail("m_axis_tlast_o is unknown");
    if ($isunknown(st_tvalid)) fail("stat_axis_tvalid_o is unknown");
    if ($isunknown(pready)) fail("pready_o is unknown");
    if ($isunknown(pslverr)) fail("pslverr_o is unknown");
    if ($isunknown(irq)) fail("irq_o is unknown");
    if (m_tvalid === 1'b1 && $isunknown({m_tkeep, m_tuser}))
      fail($sformatf(
           "m_axis_tkeep_o %b or m_axis_tuser_o %b is unknown on a valid beat", m_tkeep, m_tuser));
  endfunction

  function automatic void check_in_reset();
    check_known();
    if (s_tready !== 1'b0) fail("s_axis_tready_o is not low in reset");
    if (m_tvalid !== 1'b0) fail("m_axis_tvalid_o is not low in reset");
    if (st_tvalid !== 1'b0) fail("stat_axis_tvalid_o is not low in reset");
    if (pready !== 1'b0) fail("pready_o is not low in reset");
    if (irq !== 1'b0) fail("irq_o is not low in reset");
  endfunction

  // APB access with known results, completing in its access phase
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    #0.1;
    check_known();
    if (pready !== 1'b1) fail($sformatf("pready_o is %b in the access phase", pready));
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic error;

    // idle inputs; the design itself starts unknown
    rst_n     = 1'b1;
    s_tdata   = '0;
    s_tvalid  = 1'b0;
    s_tlast   = 1'b0;
    m_tready  = 1'b1;
    st_tready = 1'b1;
    paddr     = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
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
      check_known();
    end
    if (pready !== 1'b1) fail("pready_o is not high after reset");

    apb_read(RegId, data, error);
    if (data !== IdValue || error !== 1'b0)
      fail($sformatf("ID reads %h with pslverr %b", data, error));
    apb_read(RegStatus, data, error);
    if ($isunknown(data) || data[0] !== 1'b1 || error !== 1'b0)
      fail($sformatf("STATUS reads %h with pslverr %b, expected IDLE set", data, error));
    apb_read(RegUnmapped, data, error);
    if (error !== 1'b1) fail($sformatf("unmapped read completes with pslverr %b", error));

    repeat (RunCycles) begin
      @(negedge clk);
      check_known();
    end

    if (errors != 0) $fatal(1, "gate reset: %0d failures in %0d checks", errors, checks);
    $display("gate reset: %0d checks passed", checks);
    $finish;
  end

  initial begin
    #10000;
    $fatal(1, "gate reset: time-out");
  end

endmodule
