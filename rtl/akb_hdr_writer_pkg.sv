// Syntax items, fields and helpers of the header writer
package akb_hdr_writer_pkg;
  import akb_pkg::*;

  // Syntax items in the order they are written. A token needs a subset, and
  // the subsets of the different token kinds are each in this order.
  typedef enum logic [5:0] {
    IT_PS_START,
    IT_SL_START,
    IT_FIRST_MB,
    IT_SLICE_TYPE,
    IT_PPS_ID,
    IT_FRAME_NUM,
    IT_IDR_PIC_ID,
    IT_POC_LSB,
    IT_DPOC_BOTTOM,
    IT_DPOC_0,
    IT_DPOC_1,
    IT_DIRECT_SPATIAL,
    IT_OVERRIDE,
    IT_NUM_REF_L0,
    IT_NUM_REF_L1,
    IT_ENTRY,
    IT_CABAC_INIT,
    IT_SLICE_QP,
    IT_DEBLOCK_IDC,
    IT_ALPHA,
    IT_BETA,
    IT_CABAC_ALIGN,
    IT_HDR_MARK,
    IT_HDR_SPLICE,
    IT_SHORT_MB,
    IT_SKIP_RUN,
    IT_MB_TYPE,
    IT_PCM_ALIGN,
    IT_PCM_SAMPLES,
    IT_PCM_SPLICE,
    IT_T8_FIRST,
    IT_INTRA_MODES,
    IT_CHROMA_MODE,
    IT_SUB_TYPES,
    IT_REF_L0,
    IT_REF_L1,
    IT_MVD_L0,
    IT_MVD_L1,
    IT_CBP,
    IT_T8_SECOND,
    IT_QP_DELTA,
    IT_SPLICE,
    IT_MARK,
    IT_REJECT,
    IT_END
  } item_e;

  localparam int unsigned NumItems = int'(IT_END) + 1;

  typedef logic [NumItems-1:0] item_set_t;

  localparam int unsigned SuffixW = 2;
  localparam int unsigned SuffixLenW = 2;

  // a field for the Exp-Golomb coder, with fixed bits to append to its code
  typedef struct packed {
    hdr_cmd_t              cmd;
    entry_coding_e         coding;
    logic [SuffixW-1:0]    suffix;
    logic [SuffixLenW-1:0] suffix_len;
  } field_t;

  function automatic item_e first_item(item_set_t items);
    first_item = IT_END;
    for (int i = NumItems - 1; i >= 0; i--) begin
      if (items[i]) first_item = item_e'(i);
    end
  endfunction

  function automatic logic [1:0] first_of4(logic [3:0] bits);
    first_of4 = '0;
    for (int i = 3; i >= 0; i--) begin
      if (bits[i]) first_of4 = 2'(i);
    end
  endfunction

  function automatic logic [3:0] first_of16(logic [15:0] bits);
    first_of16 = '0;
    for (int i = 15; i >= 0; i--) begin
      if (bits[i]) first_of16 = 4'(i);
    end
  endfunction

  function automatic field_t field_u(logic [FieldW-1:0] value, logic [FieldLenW-1:0] len);
    field_u = '0;
    field_u.cmd.kind = CMD_BITS;
    field_u.cmd.len = len;
    field_u.cmd.data = value;
    field_u.coding = ENT_U;
  endfunction

  function automatic field_t field_ue(logic [31:0] value);
    field_ue = '0;
    field_ue.cmd.kind = CMD_BITS;
    field_ue.cmd.len = '0;
    field_ue.cmd.data = FieldW'(value);
    field_ue.coding = ENT_UE;
  endfunction

  function automatic field_t field_se(logic signed [31:0] value);
    field_se = '0;
    field_se.cmd.kind = CMD_BITS;
    field_se.cmd.len = '0;
    field_se.cmd.data = FieldW'(unsigned'(value));
    field_se.coding = ENT_SE;
  endfunction

  function automatic field_t field_cmd(cmd_kind_e kind, logic [FieldW-1:0] data);
    field_cmd = '0;
    field_cmd.cmd.kind = kind;
    field_cmd.cmd.len = '0;
    field_cmd.cmd.data = data;
    field_cmd.coding = ENT_U;
  endfunction

  // RawMbBits = 256 * BitDepthY + 2 * MbWidthC * MbHeightC * BitDepthC
  function automatic logic [RawMbBitsW-1:0] raw_mb_bits(
      logic [1:0] chroma_format, logic [2:0] depth_luma_minus8, logic [2:0] depth_chroma_minus8);
    logic [RawMbBitsW-1:0] luma;
    logic [RawMbBitsW-1:0] chroma;
    luma   = RawMbBitsW'(depth_luma_minus8) + RawMbBitsW'(8);
    chroma = RawMbBitsW'(depth_chroma_minus8) + RawMbBitsW'(8);
    unique case (chroma_format)
      2'd1: raw_mb_bits = (luma << 8) + (chroma << 7);
      2'd2: raw_mb_bits = (luma << 8) + (chroma << 8);
      default: raw_mb_bits = luma << 8;
    endcase
  endfunction

endpackage
