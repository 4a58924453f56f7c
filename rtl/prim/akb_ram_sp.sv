// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits are built from flops. Larger arrays are tiled
// from the ASAP7 fakeram macros, with the upper address bits selecting a row
// of macros. Arrays up to 128 bits wide use the narrow macros (128x64 when
// 128 words are enough, else 256x32 or 256x34, whichever needs fewer
// columns), and wider ones pad the width to 256 bits.
module akb_ram_sp #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 256,
    // one address bit for a single word, so the port keeps a legal range
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "akb_assert.svh"

  typedef enum int unsigned {
    MACRO_64X256,
    MACRO_256X256,
    MACRO_128X64,
    MACRO_256X32,
    MACRO_256X34
  } macro_e;

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NarrowLimit = 128;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopLimit;

  // macro choice
  localparam int unsigned Columns32 = (WIDTH + 31) / 32;
  localparam int unsigned Columns34 = (WIDTH + 33) / 34;
  localparam macro_e Macro =
      (WIDTH > NarrowLimit) ? ((DEPTH <= 64) ? MACRO_64X256 : MACRO_256X256) :
      (DEPTH <= 128) ? MACRO_128X64 :
      (Columns34 < Columns32) ? MACRO_256X34 : MACRO_256X32;

  // macro geometry
  localparam int unsigned MacroWidth =
      (Macro == MACRO_128X64) ? 64 :
      (Macro == MACRO_256X32) ? 32 :
      (Macro == MACRO_256X34) ? 34 : 256;
  localparam int unsigned MacroDepth =
      (Macro == MACRO_64X256) ? 64 : (Macro == MACRO_128X64) ? 128 : 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Columns * MacroWidth;

  if (UseFlops) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] rdata_row;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;

    assign wdata_pad  = PadWidth'(wdata_i);
    assign macro_addr = MacroAddrWidth'(addr_i);

    if (Rows > 1) begin : g_row_select
      // Rows past the last read as zero, so no index leaves the array.
      logic [2**RowWidth-1:0][PadWidth-1:0] rdata_all;
      logic [RowWidth-1:0] read_row_q;

      assign row = RowWidth'(addr_i >> MacroAddrWidth);
      assign rdata_all = (2 ** RowWidth * PadWidth)'(rdata_row);

      // remember which row answered the last read
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_o = rdata_all[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      assign row = '0;
      assign rdata_o = rdata_row[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_col
        if (Macro == MACRO_64X256) begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == MACRO_256X256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == MACRO_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

  end

  // checks, with reset tied off because the wrapper has none
  `AKB_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)
  `AKB_ASSERT(a_we_known, en_i |-> !$isunknown(we_i), clk_i, 1'b1)
  `AKB_ASSERT(a_addr_range, en_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
