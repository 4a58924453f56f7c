// Macroblock store: two slots, each a descriptor register and a beat RAM
//
// The ingress writes a macroblock's beats into a slot RAM at their beat index
// and then commits the descriptor, which marks the slot busy. The header
// writer and the residual path read the RAM through their own ports and each
// releases the slot once; the slot is free again after both releases.

`include "akb_assert.svh"

module akb_mb_store
  import akb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress writes
    input  logic                     wr_en_i,
    input  logic                     wr_slot_i,
    input  logic     [BeatAddrW-1:0] wr_addr_i,
    input  logic     [  InBeatW-1:0] wr_data_i,
    input  logic                     commit_i,
    input  logic                     commit_slot_i,
    input  mb_desc_t                 commit_desc_i,
    output logic     [ NumSlots-1:0] slot_busy_o,
    output mb_desc_t [ NumSlots-1:0] slot_desc_o,

    // header writer port
    input  logic                 hdr_rd_en_i,
    input  logic                 hdr_rd_slot_i,
    input  logic [BeatAddrW-1:0] hdr_rd_addr_i,
    output logic [  InBeatW-1:0] hdr_rd_data_o,
    input  logic                 hdr_release_i,
    input  logic                 hdr_release_slot_i,

    // residual path port
    input  logic                 res_rd_en_i,
    input  logic                 res_rd_slot_i,
    input  logic [BeatAddrW-1:0] res_rd_addr_i,
    output logic [  InBeatW-1:0] res_rd_data_o,
    input  logic                 res_release_i,
    input  logic                 res_release_slot_i
);

  logic     [NumSlots-1:0][InBeatW-1:0] ram_rdata;
  logic     [NumSlots-1:0]              wr_hit;
  logic     [NumSlots-1:0]              hdr_hit;
  logic     [NumSlots-1:0]              res_hit;
  logic                                 hdr_slot_q;
  logic                                 res_slot_q;

  mb_desc_t [NumSlots-1:0]              desc_q;
  logic     [NumSlots-1:0]              busy;
  logic     [NumSlots-1:0]              freed;
  logic     [NumSlots-1:0]              hdr_done;
  logic     [NumSlots-1:0]              res_done;

  // slot RAMs
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic                 ram_en;
    logic [BeatAddrW-1:0] ram_addr;

    assign wr_hit[s] = wr_en_i && (wr_slot_i == 1'(s));
    assign hdr_hit[s] = hdr_rd_en_i && (hdr_rd_slot_i == 1'(s));
    assign res_hit[s] = res_rd_en_i && (res_rd_slot_i == 1'(s));

    // write, then header read, then residual read
    assign ram_en = wr_hit[s] || hdr_hit[s] || res_hit[s];
    always_comb begin
      if (wr_hit[s]) begin
        ram_addr = wr_addr_i;
      end else if (hdr_hit[s]) begin
        ram_addr = hdr_rd_addr_i;
      end else begin
        ram_addr = res_rd_addr_i;
      end
    end

    akb_ram_sp #(
        .DEPTH(SlotBeats),
        .WIDTH(InBeatW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .we_i   (wr_hit[s]),
        .addr_i (ram_addr),
        .wdata_i(wr_data_i),
        .rdata_o(ram_rdata[s])
    );

    /* verilator lint_off SYNCASYNCNET */
    `AKB_ASSERT(a_one_request, $onehot0({wr_hit[s], hdr_hit[s], res_hit[s]}), clk_i, rst_ni)
    /* verilator lint_on SYNCASYNCNET */
  end

  // read data follows the slot of the last read on each port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_slot_q <= 1'b0;
      res_slot_q <= 1'b0;
    end else begin
      if (hdr_rd_en_i) begin
        hdr_slot_q <= hdr_rd_slot_i;
      end
      if (res_rd_en_i) begin
        res_slot_q <= res_rd_slot_i;
      end
    end
  end

  assign hdr_rd_data_o = ram_rdata[hdr_slot_q];
  assign res_rd_data_o = ram_rdata[res_slot_q];

  // descriptors
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (commit_i && (commit_slot_i == 1'(s))) begin
        desc_q[s] <= commit_desc_i;
      end
    end
  end

  assign slot_desc_o = desc_q;

  // busy until both consumers have released
  akb_release_join #(
      .ENTRIES(NumSlots)
  ) u_release (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_i           (commit_i),
      .take_idx_i       (commit_slot_i),
      .drop_i           (1'b0),
      .drop_idx_i       (1'b0),
      .hdr_release_i    (hdr_release_i),
      .hdr_release_idx_i(hdr_release_slot_i),
      .res_release_i    (res_release_i),
      .res_release_idx_i(res_release_slot_i),
      .busy_o           (busy),
      .freed_o          (freed),
      .hdr_done_o       (hdr_done),
      .res_done_o       (res_done)
  );

  // A slot reads free in the cycle of its last release, so that one-beat
  // macroblocks keep both slots turning over at one every two cycles.
  assign slot_busy_o = busy & ~freed;

  // protocol checks
  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_commit_free_slot, commit_i |-> !busy[commit_slot_i], clk_i, rst_ni)
  `AKB_ASSERT(a_hdr_release_once, hdr_release_i |-> !hdr_done[hdr_release_slot_i], clk_i, rst_ni)
  `AKB_ASSERT(a_res_release_once, res_release_i |-> !res_done[res_release_slot_i], clk_i, rst_ni)
  `AKB_ASSERT(a_hdr_read_busy, hdr_rd_en_i |-> busy[hdr_rd_slot_i], clk_i, rst_ni)
  `AKB_ASSERT(a_res_read_busy, res_rd_en_i |-> busy[res_rd_slot_i], clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_wr_en_known, wr_en_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_commit_known, commit_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
