// Port bundle of akb_rc as seen by the testbench
interface akb_rc_tb_if (
  input logic clk
);
  logic         rst_n;
  logic         checks_on;

  // slice requests and slice QPs
  logic [127:0] req_tdata;
  logic         req_tvalid;
  logic         req_tready;
  logic [127:0] sqp_tdata;
  logic         sqp_tvalid;
  logic         sqp_tready;

  // activity and macroblock QPs
  logic [31:0]  act_tdata;
  logic         act_tlast;
  logic         act_tvalid;
  logic         act_tready;
  logic [63:0]  mbqp_tdata;
  logic         mbqp_tlast;
  logic         mbqp_tvalid;
  logic         mbqp_tready;

  // statistics and reports
  logic [63:0]  stat_tdata;
  logic         stat_tvalid;
  logic         stat_tready;
  logic [255:0] rpt_tdata;
  logic         rpt_tvalid;
  logic         rpt_tready;

  // APB4
  logic [11:0]  paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;

  logic         irq;

  // rising edges since time 0
  longint       cycle;
endinterface
