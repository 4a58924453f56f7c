Akebia-EC interface specification
=================================

Akebia-EC turns macroblock syntax records into an H.264 Annex B byte stream.
Software and the upstream pipeline describe every slice completely, so the
block keeps no state between slices and nothing from a parameter set. This
document fixes what is seen at the ports and the registers. The bitstream
syntax itself is that of ITU-T H.264 (the Recommendation), restricted to the
subset given in `Supported subset`_.

Ports
-----

All ports are synchronous to ``clk_i``. Every bus is little-endian: bit 0 is
the least significant bit, and field ``[a:b]`` occupies bits ``a`` down to
``b``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - Clock, 480 MHz target
   * - ``rst_ni``
     - in
     - Active-low reset, asserted asynchronously and released inside the block
       on ``clk_i`` (see `Reset`_)
   * - ``s_axis_tdata_i[255:0]``
     - in
     - Record beats
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - AXI4-Stream handshake of the record input
   * - ``s_axis_tlast_i``
     - in
     - Last beat of a parameter-set record or of a slice
   * - ``m_axis_tdata_o[63:0]``
     - out
     - NAL unit bytes, first byte in ``[7:0]``
   * - ``m_axis_tkeep_o[7:0]``
     - out
     - Byte enables, contiguous from bit 0
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - AXI4-Stream handshake of the NAL output
   * - ``m_axis_tlast_o``
     - out
     - Last beat of a NAL unit packet
   * - ``m_axis_tuser_o[9:0]``
     - out
     - ``[7:0]`` stream tag, ``[8]`` start of packet, ``[9]`` abort
   * - ``stat_axis_tdata_o[63:0]``
     - out
     - Statistics record
   * - ``stat_axis_tvalid_o``, ``stat_axis_tready_i``
     - out, in
     - AXI4-Stream handshake of the statistics sideband
   * - ``paddr_i[11:0]``, ``psel_i``, ``penable_i``, ``pwrite_i``,
       ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - in
     - APB4 requester signals
   * - ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
     - out
     - APB4 completer signals
   * - ``irq_o``
     - out
     - Level interrupt, the OR of the enabled sticky error bits

Build parameters
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Effect
   * - ``MAX_WIDTH_MBS``
     - 512
     - Widest picture in macroblocks; sizes the neighbor store
   * - ``CABAC_EN``
     - 1
     - CABAC slices can be coded
   * - ``TRANSFORM_8X8_EN``
     - 1
     - ``transform_8x8_mode_flag`` may be set
   * - ``HIGH422_EN``
     - 1
     - 4:2:2 chroma and 9- or 10-bit samples

Ports, record formats and the register map are the same in every build. A
record that needs a feature the build lacks is rejected with error
UNSUPPORTED.

Supported subset
----------------

The block codes progressive frames of the Constrained Baseline, Baseline,
Main, Extended (without SP and SI slices and data partitioning), High, High 10
and High 4:2:2 profiles, with 8- to 10-bit samples in 4:0:0, 4:2:0 or 4:2:2
and pictures up to ``MAX_WIDTH_MBS`` macroblocks wide and 139,264 macroblocks
in all. Field pictures, MBAFF, slice groups (FMO), arbitrary slice order beyond
what the records carry, redundant pictures, SP and SI slices, 4:4:4 and
separate colour planes are outside the subset. The block does not check that
the records obey the limits of a profile or level, except where it must
(`level_prefix`, see `CAVLC residual`_).

Records
-------

A record is a sequence of 256-bit beats. Bits ``[3:0]`` of a record's first
beat give its kind.

.. list-table::
   :header-rows: 1

   * - Kind
     - Record
   * - 1
     - Parameter set (SPS or PPS as a field list)
   * - 2
     - Slice descriptor, which opens a slice
   * - 3
     - Macroblock, only inside a slice

A slice is its descriptor followed by one or more macroblock records. The
input carries ``tlast`` on the last beat of a parameter-set record and on the
last beat of the last macroblock of a slice, and nowhere else. After reset the
first beat must open a record. Every bit that this section does not name is
reserved and must be zero.

Field lists
^^^^^^^^^^^

Parameter sets and the tail of a slice descriptor are lists of 64-bit entries,
four to a beat. Entry ``e`` of a list is in beat ``e / 4`` of the list, bits
``[64*(e%4)+63 : 64*(e%4)]``. Unused entries of the last beat are zero.

.. list-table:: Entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - ``[31:0]``
     - value
     - u(n): the value, below 2^n. ue(v): 0 to 2^32-2. se(v): two's
       complement, -(2^31-1) to 2^31-1
   * - ``[37:32]``
     - width
     - u(n): n, 1 to 32. ue(v) and se(v): 0
   * - ``[41:40]``
     - coding
     - 0 u(n), 1 ue(v), 2 se(v); 3 is illegal
   * - ``[63:42]``, ``[39:38]``
     - reserved
     - zero

The entries are written in order with the Recommendation's u(n), ue(v) and
se(v) codings (clauses 7.2 and 9.1). The block adds nothing between entries,
so whatever syntax software expresses (VUI, HRD parameters, scaling lists,
``pred_weight_table()``) is coded as given.

Parameter-set record
^^^^^^^^^^^^^^^^^^^^

The first beat is a header; the entries follow from the second beat on, so the
record is ``1 + ceil(entry_count / 4)`` beats long.

.. list-table:: Parameter-set header beat
   :header-rows: 1

   * - Bits
     - Field
   * - ``[3:0]``
     - kind = 1
   * - ``[11:4]``
     - stream_tag
   * - ``[16:12]``
     - nal_unit_type, 7 (SPS) or 8 (PPS)
   * - ``[18:17]``
     - nal_ref_idc
   * - ``[41:32]``
     - entry_count, 1 to 1023

The record becomes one NAL unit: the NAL header byte, the entries, then
``rbsp_trailing_bits()``.

Slice record
^^^^^^^^^^^^

A slice record opens with two fixed descriptor beats, then
``ceil(tail_entry_count / 4)`` beats of tail entries, then the macroblock
records. Because no state is kept between slices, the descriptor carries every
sequence and picture parameter that the slice header or the macroblock layer
depends on. Software must keep these consistent with the parameter sets that
it sends; the block cannot check them.

.. list-table:: Descriptor beat 0
   :header-rows: 1
   :widths: 14 46 40

   * - Bits
     - Field
     - Legal values
   * - ``[3:0]``
     - kind = 2
     -
   * - ``[11:4]``
     - stream_tag
     - any
   * - ``[16:12]``
     - nal_unit_type
     - 1, or 5 (IDR)
   * - ``[18:17]``
     - nal_ref_idc
     - nonzero when IDR
   * - ``[26:19]``
     - profile_idc
     - any; 66, 77 and 88 limit ``level_prefix``
   * - ``[28:27]``
     - chroma_format_idc
     - 0, 1; 2 with ``HIGH422_EN``
   * - ``[31:29]``
     - bit_depth_luma_minus8
     - 0; 1 or 2 with ``HIGH422_EN``
   * - ``[34:32]``
     - bit_depth_chroma_minus8
     - 0; 1 or 2 with ``HIGH422_EN``
   * - ``[44:35]``
     - pic_width_in_mbs_minus1
     - below ``MAX_WIDTH_MBS``
   * - ``[54:45]``
     - pic_height_in_map_units_minus1 (frames, so rows of macroblocks)
     - PicSizeInMbs at most 139,264
   * - ``[72:55]``
     - first_mb_in_slice
     - below PicSizeInMbs
   * - ``[76:73]``
     - slice_type as coded
     - 0 to 9; P (0, 5), B (1, 6), I (2, 7); SP and SI are UNSUPPORTED
   * - ``[84:77]``
     - pic_parameter_set_id
     - any
   * - ``[100:85]``
     - frame_num
     - below MaxFrameNum
   * - ``[104:101]``
     - log2_max_frame_num_minus4
     - 0 to 12
   * - ``[120:105]``
     - idr_pic_id
     - any
   * - ``[122:121]``
     - pic_order_cnt_type
     - 0, 1, 2
   * - ``[138:123]``
     - pic_order_cnt_lsb
     - below MaxPicOrderCntLsb
   * - ``[142:139]``
     - log2_max_pic_order_cnt_lsb_minus4
     - 0 to 12
   * - ``[143]``
     - bottom_field_pic_order_in_frame_present_flag
     - any
   * - ``[144]``
     - delta_pic_order_always_zero_flag
     - any
   * - ``[145]``
     - redundant_pic_cnt_present_flag
     - 0; 1 is UNSUPPORTED
   * - ``[146]``
     - slice groups present (num_slice_groups_minus1 > 0)
     - 0; 1 is UNSUPPORTED
   * - ``[147]``
     - direct_spatial_mv_pred_flag
     - any
   * - ``[148]``
     - num_ref_idx_active_override_flag
     - any
   * - ``[153:149]``
     - num_ref_idx_l0_active_minus1
     - 0 to 31, the active value for this slice
   * - ``[158:154]``
     - num_ref_idx_l1_active_minus1
     - 0 to 31, the active value for this slice
   * - ``[159]``
     - entropy_coding_mode_flag
     - 0; 1 with ``CABAC_EN``
   * - ``[161:160]``
     - cabac_init_idc
     - 0 to 2 in CABAC P and B slices
   * - ``[168:162]``
     - pic_init_qp_minus26, signed
     - -(26 + QpBdOffsetY) to 25
   * - ``[175:169]``
     - slice_qp_delta, signed
     - SliceQPY from -QpBdOffsetY to 51
   * - ``[176]``
     - deblocking_filter_control_present_flag
     - any
   * - ``[178:177]``
     - disable_deblocking_filter_idc
     - 0 to 2
   * - ``[182:179]``
     - slice_alpha_c0_offset_div2, signed
     - -6 to 6
   * - ``[186:183]``
     - slice_beta_offset_div2, signed
     - -6 to 6
   * - ``[187]``
     - transform_8x8_mode_flag
     - 0; 1 with ``TRANSFORM_8X8_EN``
   * - ``[188]``
     - direct_8x8_inference_flag
     - any
   * - ``[198:189]``
     - tail_entry_count
     - 0 to 1023

.. list-table:: Descriptor beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - ``[31:0]``
     - delta_pic_order_cnt_bottom, signed
   * - ``[63:32]``
     - delta_pic_order_cnt[0], signed
   * - ``[95:64]``
     - delta_pic_order_cnt[1], signed

A field that the slice header does not carry, because of a flag, the slice
type or another field, is ignored and not checked against its legal values.
For example, ``slice_alpha_c0_offset_div2`` is ignored when
``disable_deblocking_filter_idc`` is 1, and ``pic_order_cnt_lsb`` and
``log2_max_pic_order_cnt_lsb_minus4`` are ignored when ``pic_order_cnt_type``
is 1 or 2. The num_ref_idx fields always hold the active counts; they
are written to the header only when ``num_ref_idx_active_override_flag`` is
set.

The slice header is written in the order of the Recommendation's clause
7.3.3 with ``field_pic_flag``, ``colour_plane_id``, ``redundant_pic_cnt``,
``sp_for_switch_flag``, ``slice_qs_delta`` and ``slice_group_change_cycle``
absent:

#. ``first_mb_in_slice`` ue, ``slice_type`` ue, ``pic_parameter_set_id`` ue,
   ``frame_num`` u(log2_max_frame_num_minus4 + 4)
#. ``idr_pic_id`` ue when IDR
#. for ``pic_order_cnt_type`` 0: ``pic_order_cnt_lsb`` u(log2 + 4), then
   ``delta_pic_order_cnt_bottom`` se when the bottom-field flag is set
#. for type 1 without ``delta_pic_order_always_zero_flag``:
   ``delta_pic_order_cnt[0]`` se, then ``delta_pic_order_cnt[1]`` se when the
   bottom-field flag is set
#. ``direct_spatial_mv_pred_flag`` u(1) in B slices
#. ``num_ref_idx_active_override_flag`` u(1) in P and B slices, and when set
   ``num_ref_idx_l0_active_minus1`` ue, and in B slices
   ``num_ref_idx_l1_active_minus1`` ue
#. the tail entries, which carry ``ref_pic_list_modification()``,
   ``pred_weight_table()`` and ``dec_ref_pic_marking()`` as the slice needs
   them
#. ``cabac_init_idc`` ue in CABAC P and B slices
#. ``slice_qp_delta`` se
#. when ``deblocking_filter_control_present_flag`` is set:
   ``disable_deblocking_filter_idc`` ue, and unless it is 1,
   ``slice_alpha_c0_offset_div2`` se and ``slice_beta_offset_div2`` se

The header is followed by the slice data of clause 7.3.4 and by
``rbsp_slice_trailing_bits()``, which for a CAVLC slice is
``rbsp_trailing_bits()``.

Macroblock record
^^^^^^^^^^^^^^^^^

Each macroblock is one header beat, then its motion beats, then its block
beats. Macroblocks follow in address order from ``first_mb_in_slice``, so a
skipped macroblock is a record of its own (one header beat).

.. list-table:: Macroblock header beat
   :header-rows: 1
   :widths: 14 40 46

   * - Bits
     - Field
     - Notes
   * - ``[3:0]``
     - kind = 3
     -
   * - ``[4]``
     - mb_skip
     - P_Skip or B_Skip; every other field of the beat is ignored
   * - ``[10:5]``
     - mb_type
     - numbered as the Recommendation numbers it for the slice type
       (I 0..25, P 0..30, B 0..48)
   * - ``[11]``
     - transform_size_8x8_flag
     -
   * - ``[17:12]``
     - coded_block_pattern
     - CodedBlockPatternLuma in ``[15:12]``, CodedBlockPatternChroma in
       ``[17:16]``; ignored for Intra 16x16, whose mb_type carries it
   * - ``[24:18]``
     - mb_qp_delta, signed
     - -(26 + QpBdOffsetY / 2) to 25 + QpBdOffsetY / 2
   * - ``[40:25]``
     - sub_mb_type[i] in ``[25+4i +: 4]``
     - P_8x8, P_8x8ref0 and B_8x8 only
   * - ``[56:41]``
     - prev_intra_pred_mode_flag[i] in bit ``41+i``
     - 16 entries for Intra 4x4, entries 0 to 3 for Intra 8x8
   * - ``[104:57]``
     - rem_intra_pred_mode[i] in ``[57+3i +: 3]``
     - as for the flags
   * - ``[106:105]``
     - intra_chroma_pred_mode
     - intra macroblocks with chroma
   * - ``[126:107]``
     - ref_idx_l0[i] in ``[107+5i +: 5]``
     - i is mbPartIdx, or the 8x8 index for 8x8 types
   * - ``[146:127]``
     - ref_idx_l1[i] in ``[127+5i +: 5]``
     - as for list 0

Header fields that the macroblock's type does not use are ignored, so they may
hold anything. The reserved bits ``[255:147]`` must be zero, except in a skip
beat, where they are ignored with the other fields.

Motion beats follow only for inter macroblocks other than B_Direct_16x16: two
beats for list 0 when any partition or sub-macroblock other than B_Direct_8x8
predicts from list 0, then two beats for list 1 when any partition or
sub-macroblock other than B_Direct_8x8 predicts from list 1. A pair of beats
holds sixteen motion vector differences indexed by ``luma4x4BlkIdx``; entry
``n`` is in beat ``n / 8`` of the pair, bits ``[32*(n%8)+31 : 32*(n%8)]``,
with the horizontal component in the low 16 bits and the vertical component
in the high 16 bits, both signed. The entry coded for a partition or sub-macroblock partition is
the one at its first 4x4 block (for example blocks 0 and 8 for 16x8, and 4i to
4i+3 for an 8x8 sub-macroblock of 4x4 partitions). Other entries, and
sub-macroblocks of type B_Direct_8x8, are ignored.

Block beats follow in syntax order, each holding sixteen signed 16-bit levels,
entry ``n`` in ``[16n+15 : 16n]``, in the scan order of the Recommendation's
clause 8.5.6 (frame zig-zag):

#. Intra 16x16: the DC block (always present).
#. Luma: for each 8x8 quadrant ``q`` whose CodedBlockPatternLuma bit is set,
   four beats. Without the 8x8 transform these are the 4x4 blocks
   ``4q`` to ``4q+3`` (in Intra 16x16 their position 0 is zero and
   positions 1 to 15 are the AC levels). With ``transform_size_8x8_flag``
   beat ``k`` of the four carries positions ``16k`` to ``16k+15`` of the 8x8
   zig-zag scan.
#. Chroma DC when CodedBlockPatternChroma is not zero: one beat for Cb and one
   for Cr, with the 4 (4:2:0) or 8 (4:2:2) levels in entries 0 upward, in the
   order of ``chroma_dc_level`` in the bitstream. Other entries are zero.
#. Chroma AC when CodedBlockPatternChroma is 2: the 4 (4:2:0) or 8 (4:2:2)
   blocks of Cb by ``chroma4x4BlkIdx``, then those of Cr, each with position 0
   zero and positions 1 to 15 the AC levels.

A coded block may have all levels zero; CAVLC then codes TotalCoeff 0. Every
level fits its 16 bits for any supported bit depth, since the Recommendation
bounds levels by 2^(7 + BitDepth).

An I_PCM macroblock has its samples in place of motion and block beats:
sixteen unsigned 16-bit samples to a beat, entry ``n`` in ``[16n+15 : 16n]``,
in bitstream order (256 luma samples in raster order, then the Cb samples and
the Cr samples in raster order). That is 16 beats in 4:0:0, 24 in 4:2:0 and
32 in 4:2:2. Each sample must be below 2^BitDepth of its component.

Record examples
^^^^^^^^^^^^^^^

A P macroblock of type P_L0_16x16 with ``coded_block_pattern`` 0x21 (luma
quadrant 0, chroma DC and AC) in 4:2:0 is 1 + 2 + 4 + 2 + 8 = 17 beats: the
header, two list-0 motion beats, four luma 4x4 beats, the Cb and Cr DC beats
and eight chroma AC beats. An I_NxN macroblock with the 8x8 transform and
``coded_block_pattern`` 0x0F is 1 + 16 beats.

Validation and errors
---------------------

The ingress checks every record as it arrives, one beat a cycle. An error in a
slice aborts the slice: the ingress discards input up to and including the
slice's ``tlast`` and the block continues with the next record. The error
codes are:

.. list-table::
   :header-rows: 1
   :widths: 6 18 76

   * - Code
     - Name
     - Cause
   * - 1
     - KIND
     - A record's first beat has an unknown kind, a macroblock record outside
       a slice, or a beat that should open a macroblock record is not one
   * - 2
     - FRAMING
     - ``tlast`` on a beat other than the last of a parameter set or of a
       macroblock, or missing on the last beat of a parameter set
   * - 3
     - UNSUPPORTED
     - A feature outside the subset or the build: SP or SI slice, slice groups,
       redundant pictures, ``chroma_format_idc`` 3, bit depth above 10, a
       picture wider than ``MAX_WIDTH_MBS``, or a feature whose build
       parameter is 0
   * - 4
     - DESC_FIELD
     - A descriptor field outside its legal values, or a reserved bit set
   * - 5
     - ENTRY
     - An illegal field-list entry, or a nonzero unused entry of the last beat
   * - 6
     - MB_ADDR
     - A macroblock beyond the last of the picture
   * - 7
     - MB_TYPE
     - ``mb_type`` or a used ``sub_mb_type`` beyond the table of the slice type,
       a skip in an I slice, or P_8x8ref0 in a CABAC slice
   * - 8
     - MB_FIELD
     - A ``transform_size_8x8_flag`` of 1 where the syntax cannot carry it,
       CodedBlockPatternChroma of 3 or nonzero in 4:0:0, a ``ref_idx`` at or
       above the active count where ``ref_idx`` is coded (with one active
       reference the field is ignored), ``mb_qp_delta`` out of range where it
       is coded, or a reserved header bit set
   * - 9
     - LEVEL
     - A nonzero level where the format requires zero (position 0 of an AC
       beat, chroma DC entries beyond the block)
   * - 10
     - PCM_SAMPLE
     - An I_PCM sample at or above 2^BitDepth
   * - 11
     - EMPTY_8X8
     - In a CABAC slice, an 8x8-transform quadrant with its coded block
       pattern bit set and all 64 levels zero
   * - 12
     - LEVEL_PREFIX
     - Found by the CAVLC coder: a level that needs ``level_prefix`` above 15
       when ``profile_idc`` is 66, 77 or 88
   * - 13
     - PS_HEADER
     - A parameter-set header with ``nal_unit_type`` other than 7 or 8, an
       entry count of 0, or a reserved bit set

What is output for an erroneous record:

* An error in a parameter-set header or in either fixed descriptor beat
  produces no packet. A descriptor rejected this way still sends its slice
  record, flagged rejected (see the statistics sideband).
* An error in a parameter-set entry, a tail entry or a macroblock closes the
  record's packet with ``tlast`` and the abort flag. The packet holds the start
  code, the NAL header byte and the whole bytes of the RBSP bits written
  before the erroneous entry or macroblock, with emulation prevention applied
  and no final 0x03; bits of an incomplete last byte are dropped. An
  ``mb_skip_run`` belongs to the coded macroblock that follows it, so a run
  before an erroneous macroblock is not in the packet. In a CABAC slice the
  bits written are those the arithmetic coder has put out by the end of the
  last macroblock before the erroneous one; the bits still held in its low
  register and its outstanding bits are not written, since an aborted slice
  is not flushed.
* The LEVEL_PREFIX error is found by the coder after the ingress has passed
  the record on, and only for the first such level of a slice. The packet is
  closed with the abort flag in the same way, but where it ends is not fixed:
  it holds at least the bytes up to the end of the macroblock before the
  erroneous one, and no more than the bytes that the slice would have had up
  to the end of the erroneous macroblock. The rest of the slice is coded and
  discarded.
* After an ingress error the rest of the record is discarded without being
  checked, so one record reports at most one ingress error. An ingress error
  in a slice that the coder has already aborted is reported (counted, sticky
  bit, capture) but changes no output; in particular the next slice is output
  intact.
* Where one beat breaks several rules, one error is reported, the first in
  this order: UNSUPPORTED, DESC_FIELD, PS_HEADER, ENTRY (in entry order),
  KIND, MB_ADDR, MB_TYPE, MB_FIELD, LEVEL, PCM_SAMPLE, EMPTY_8X8, FRAMING.
* A field-list entry error keeps the good entries before it in the packet;
  a FRAMING error on an entry beat keeps none of that beat's entries.
* When the ingress has already discarded to ``tlast`` because of a KIND error,
  a descriptor that arrived in that discarded stretch is lost with it. A
  parameter set whose last beat lacks ``tlast`` is discarded up to the next
  ``tlast`` in the same way, and a descriptor in that stretch is lost and gets
  no record.

Every error sets its sticky bit, is counted in ``CNT_ERRORS`` and, when it is
the first since the sticky register was last all zero, is captured in
``ERR_FIRST`` and ``ERR_FIRST_MB``. The macroblock address captured is that of
the macroblock being checked (or expected), ``first_mb_in_slice`` for errors in
a descriptor's tail, and 0 for parameter sets, fixed descriptor beats and a
bad first beat outside a slice. The stream tag captured is the slice's or
parameter set's, or bits ``[11:4]`` of the offending beat for an error in the
first beat of a record outside a slice. A beat inside a slice that should
open a macroblock record takes the slice's tag.

Errors are captured in the order in which they are found, and that is not
always record order. The ingress finds its errors in record order as the
records arrive. The coder finds LEVEL_PREFIX errors in record order as well,
but only when it codes the macroblock, and by then the ingress may have found
an error in a later record. When both an ingress error and a coder error have
occurred since the sticky register was last all zero, ``ERR_FIRST`` and
``ERR_FIRST_MB`` hold the one that was found first. That is either the first
ingress error or the first coder error of that period, and which of the two
is not specified. Both registers always describe the same error.

Output
------

Each NAL unit leaves as one packet on ``m_axis``: the four-byte start code
``00 00 00 01``, the NAL header byte
(``nal_ref_idc << 5 | nal_unit_type``), then the RBSP with emulation
prevention applied as in clause 7.4.1: wherever the payload would contain
two zero bytes followed by a byte of value 0 to 3, a byte 0x03 is inserted
after the two zero bytes, and a payload that ends in a zero byte gets a
final 0x03. The start code and the NAL header byte are not subject to
emulation prevention. Bytes leave in stream order with the first in
``tdata[7:0]``. Every beat but the last of a packet has all eight ``tkeep``
bits set; the last beat's ``tkeep`` is contiguous from bit 0. ``tuser[7:0]``
carries the record's stream tag on every beat, ``tuser[8]`` is set on the
first beat of each packet, and ``tuser[9]`` is set on the last beat of an
aborted packet. The last beat of a packet always carries at least one byte,
aborted packets included. NAL units leave in record order.

The RBSP of a slice is the slice header, the slice data and
``rbsp_slice_trailing_bits()``. For a CAVLC slice the data is coded as in
clause 7.3.4: in P and B slices ``mb_skip_run`` ue precedes every coded
macroblock (0 when the previous macroblock was coded) and a run of skipped
macroblocks at the end of the slice is written as a final ``mb_skip_run`` with
no macroblock after it.

CAVLC macroblock layer
^^^^^^^^^^^^^^^^^^^^^^

The macroblock layer is that of clause 7.3.5 with the record's values:
``mb_type`` ue; for I_PCM ``pcm_alignment_zero_bit`` to the byte boundary and
the samples, u(BitDepthY) then u(BitDepthC); ``transform_size_8x8_flag``
u(1) before ``mb_pred`` for I_NxN when ``transform_8x8_mode_flag`` is set;
``prev_intra4x4_pred_mode_flag`` u(1) and ``rem_intra4x4_pred_mode`` u(3) (or
the 8x8 pair); ``intra_chroma_pred_mode`` ue when ChromaArrayType is 1 or 2;
``ref_idx`` te(v) with cMax equal to the active count minus one, present when
that count is above one and, for P_8x8ref0, never; ``mvd`` se, horizontal
then vertical; ``sub_mb_type`` ue; ``coded_block_pattern`` me(v) with table
9-4 (column by ChromaArrayType and by Intra 4x4 or 8x8 prediction);
``transform_size_8x8_flag`` u(1) after it under the conditions of 7.3.5;
``mb_qp_delta`` se when the pattern is nonzero or the type is Intra 16x16;
then the residual.

CAVLC residual
^^^^^^^^^^^^^^

Residual blocks are coded with ``residual_block_cavlc()`` of clause 7.3.5.3.2
and the tables of clause 9.2. nC follows clause 9.2.1, so an unavailable
neighbor is excluded, a skipped neighbor counts 0, an I_PCM neighbor counts 16,
an Intra 16x16 neighbor counts the TotalCoeff of its AC block, and a neighbor
coded with the 8x8 transform counts the TotalCoeff of the interleaved 4x4 part
at the same ``luma4x4BlkIdx``. Chroma DC uses nC -1 (4:2:0) or -2 (4:2:2).
The levels of an 8x8 block are split into four interleaved 4x4 blocks: 4x4
block ``i`` of quadrant ``q`` takes positions ``4k + i`` (k = 0 to 15) of the
8x8 scan. Availability follows clause 6.4.8 within the slice, so a neighbor in
an earlier slice is unavailable.

Levels are coded as in clause 9.2.2.1: ``level_prefix`` is the smallest that
can carry ``levelCode`` with the current ``suffixLength``, with the escapes
at ``level_prefix`` 14 (suffixLength 0) and 15 and above. When
``profile_idc`` is 66, 77 or 88 a level that needs ``level_prefix`` above 15
raises LEVEL_PREFIX. Other profiles allow the longer escapes, which every
16-bit level fits.

CABAC slices
^^^^^^^^^^^^

A CABAC slice is coded as in clauses 7.3.4 and 9.3: the slice header, then
``cabac_alignment_one_bit`` to the byte boundary, then for every macroblock
``mb_skip_flag`` (P and B slices), the macroblock layer when it is not
skipped, and ``end_of_slice_flag``, all arithmetic coded with the contexts
initialized from SliceQPY and ``cabac_init_idc`` (the I-slice tables in I
slices). An I_PCM macroblock ends its ``mb_type`` with the terminate bin, after
which the coder flushes, ``pcm_alignment_zero_bit`` pads to the byte boundary,
the samples follow and the coder is initialized again with the contexts kept.
A CABAC slice ends with the arithmetic coder's flush,
whose last written bit is the ``rbsp_stop_one_bit``, then zero bits to the byte
boundary. The Recommendation bounds the bins of a picture by its VCL bytes
(clause 7.4.2.10). Since the block sees one slice at a time, it applies the
bound to each slice with the slice's own macroblock count, so the allowances of
the slices of a picture add up to the picture's. After the trailing bits it
appends the fewest ``cabac_zero_word`` (each 0x0000, which becomes
``00 00 03`` in the packet) that make

    96 x BinCount <= 1024 x Bytes + 3 x RawMbBits x SliceMbs

true, where BinCount is the number of bins of the slice, Bytes is the packet
length without the start code (NAL header and emulation-prevention bytes
included, each added word counting 3), SliceMbs is the number of macroblocks
of the slice and RawMbBits = 256 x BitDepthY + 2 x MbWidthC x MbHeightC x
BitDepthC. Judging each slice against the whole picture's macroblock count
instead would let a picture of several slices exceed the bound.

Statistics sideband
-------------------

When ``CTRL.STAT_EN`` is set, the assembler sends one record for every
macroblock and one for every slice on ``stat_axis``, in the order of the
output. A full sideband stalls the block, and no record is dropped. When the
enable is clear no record is made. A change of ``STAT_EN`` takes effect at the
start of a packet, so a slice sends every record or none.

.. list-table:: Macroblock record
   :header-rows: 1

   * - Bits
     - Field
   * - ``[1:0]``
     - kind = 1
   * - ``[9:2]``
     - stream tag
   * - ``[27:10]``
     - macroblock address
   * - ``[47:28]``
     - coded bits
   * - ``[48]``
     - skipped
   * - ``[63:49]``
     - zero

The coded bits of a macroblock are the RBSP bits (before emulation prevention)
written from the end of the previous macroblock, or of the slice header and
its alignment for the first, to the end of this one. In a CAVLC slice a coded
macroblock therefore includes the ``mb_skip_run`` before it, a skipped
macroblock counts 0 except the last of a slice, which carries the final
``mb_skip_run``, and the trailing bits are not counted. In a CABAC slice the
count is the change, over the macroblock's bins, of the bits written plus the
outstanding bits of the arithmetic coder, and the flush at the end of the
slice counts in the last macroblock. An I_PCM macroblock of a CABAC slice
counts its bins and the flush in the same way, plus its alignment and sample
bits, plus its ``end_of_slice_flag``; ``cabac_alignment_one_bit`` and the
``cabac_zero_word`` padding are not counted.

.. list-table:: Slice record
   :header-rows: 1

   * - Bits
     - Field
   * - ``[1:0]``
     - kind = 2
   * - ``[9:2]``
     - stream tag
   * - ``[10]``
     - aborted
   * - ``[11]``
     - rejected
   * - ``[43:12]``
     - bytes of the packet, start code and emulation-prevention bytes included
   * - ``[61:44]``
     - macroblocks sent with a macroblock record
   * - ``[63:62]``
     - zero

The byte count is 32 bits wide and holds the largest slice that the subset
allows.

An aborted slice sends no further macroblock record after the abort, and its
slice record follows the packet's last byte. The skipped macroblocks just
before the erroneous one still send their records, with 0 bits.

Every slice descriptor that the ingress takes gets one slice record, a
rejected one included, so a rate controller can pair records with the slices
it planned. A descriptor rejected in its fixed beats (an UNSUPPORTED,
DESC_FIELD or FRAMING error) makes no packet. Its slice record has
``rejected`` set, ``aborted`` clear, zero bytes and zero macroblocks and the
stream tag of the descriptor (bits ``[11:4]`` of its first beat), and it
leaves in output order: after every record of the slices before it and
before any record of the slices after it. A descriptor lost in a stretch
discarded after a KIND error, or after a parameter set whose last beat lacks
``tlast``, was never taken and gets no record.

Registers
---------

The APB4 completer has no wait states: ``pready_o`` is high whenever the block
is out of reset, and read data is returned in the access phase. Addresses are
byte addresses of 32-bit registers. An access to an address that is not in the
table, or not a multiple of four, completes with ``pslverr_o`` and has no
effect. ``pprot_i`` is ignored. A write updates only the bytes whose
``pstrb_i`` bit is set; a write with ``pstrb_i`` zero changes nothing. A write
to a read-only register is ignored without an error. Bits that the table gives
no field read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x414B4543
   * - 0x004
     - VERSION
     - RO
     - 0x00010101 (release 1.1.1)
   * - 0x008
     - BUILD
     - RO
     - ``[0]`` CABAC, ``[1]`` TRANSFORM_8X8, ``[2]`` HIGH422,
       ``[31:16]`` ``MAX_WIDTH_MBS``
   * - 0x010
     - CTRL
     - RW
     - ``[0]`` ENABLE (reset 1): when clear, ``s_axis_tready_o`` is held low
       and work in flight completes. ``[1]`` STAT_EN (reset 0)
   * - 0x014
     - IRQ_EN
     - RW
     - ``[13:1]`` enable for the sticky bit of the same position (reset 0)
   * - 0x018
     - STATUS
     - RO
     - ``[0]`` IDLE: no record in flight and every queue empty. ``[1]``
       IN_RECORD: the ingress is inside a record or still holds one of its
       beats, which can be long after the record's ``tlast`` was taken
   * - 0x01C
     - ERR_STICKY
     - W1C
     - bit n set when an error of code n occurs (bits 1 to 13)
   * - 0x020
     - ERR_FIRST
     - RO
     - ``[3:0]`` code, ``[15:8]`` stream tag, ``[31]`` valid (ERR_STICKY is
       not zero)
   * - 0x024
     - ERR_FIRST_MB
     - RO
     - ``[17:0]`` macroblock address
   * - 0x028
     - CNT_ERRORS
     - RC
     - error events
   * - 0x040
     - CNT_SLICES
     - RC
     - slice packets completed without abort
   * - 0x044
     - CNT_NALS
     - RC
     - packets completed, aborted ones included
   * - 0x048
     - CNT_MBS
     - RC
     - macroblocks written to packets that were not aborted before them
   * - 0x04C
     - CNT_BINS
     - RC
     - every bin of a CABAC slice (regular, bypass and terminate) entering
       the context memory
   * - 0x050
     - CNT_BYTES
     - RC
     - bytes transferred on ``m_axis``
   * - 0x054
     - CNT_ABORTS
     - RC
     - packets closed with the abort flag
   * - 0x058
     - CNT_IN_BEATS
     - RC
     - beats accepted on ``s_axis``
   * - 0x05C
     - CNT_OUT_BEATS
     - RC
     - beats transferred on ``m_axis``
   * - 0x060
     - CNT_BIN_CYCLES
     - RC
     - for every CABAC slice, the cycles from its first bin entering the
       context memory to its last, both included
   * - 0x064
     - FIRST_BIN_LAST
     - RO
     - cycles from the last descriptor beat (tail included) of the most recent
       CABAC slice to its first bin leaving the binarizer; 0 after reset

Counters are 32 bits and wrap. RC means that a write of any value (with any
``pstrb_i`` bit set) clears the counter. The five counters of port transfers
(``CNT_IN_BEATS``, ``CNT_OUT_BEATS``, ``CNT_BYTES``, ``CNT_NALS`` and
``CNT_ABORTS``) lag the ports by exactly one cycle: a transfer is counted in
the cycle after its handshake, so a read in the cycle of the transfer or in
the next cycle still returns the count without it. The other counters count
an event in the cycle in which it occurs. ``irq_o`` is registered: it rises in
the cycle after an enabled sticky bit sets and falls in the cycle after the
last enabled sticky bit clears.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A counter write in the cycle the counter counts
     - The clear applies first and the event is counted, so the counter then
       holds the events of that cycle alone. A transfer counter counts in the
       write's access phase the transfers whose handshake was in the cycle
       before it. Those are what the counter holds after the clear, and the
       transfers of the access phase itself are added in the next cycle. A
       clear thus keeps every transfer from the cycle before the access phase
       on. With one input beat in every cycle, for example, ``CNT_IN_BEATS``
       reads 1 in the cycle after the write and 2 in the cycle after that
   * - A W1C write to ERR_STICKY in the cycle an error of the same code occurs
     - The bit stays set
   * - A W1C write that clears every sticky bit in the cycle another error
       occurs
     - ERR_FIRST captures the new error
   * - Errors from the ingress and the coder in one cycle
     - Both bits set and both are counted; ERR_FIRST takes the ingress error
   * - An ingress error and a coder error both outstanding since ERR_STICKY
       was last zero
     - ERR_FIRST and ERR_FIRST_MB hold whichever was found first, either the
       first ingress error or the first coder error since that point. Which
       one is free
   * - A read of a counter in the cycle it counts
     - The value before the event. A transfer counter returns the value
       without the transfers of the read's cycle and of the cycle before
   * - A read of STATUS in the cycle a beat is taken on ``s_axis``
     - The status before that beat
   * - A descriptor while the previous slice drains
     - Accepted when one of the two slice contexts is free, otherwise
       ``s_axis_tready_o`` stays low until a context frees; output order is
       record order either way
   * - Writing CTRL.ENABLE to 0 inside a record
     - Input stops at the next beat and resumes where it stopped when the bit
       is set again

Reset
-----

``rst_ni`` is asserted asynchronously; the block releases its internal reset
two rising edges of ``clk_i`` after ``rst_ni`` rises, through a reset
synchronizer, so that every flop leaves reset on the same edge. While the
internal reset is asserted ``s_axis_tready_o``, ``m_axis_tvalid_o``,
``stat_axis_tvalid_o``, ``pready_o`` and ``irq_o`` are low, so no port accepts
or offers a transfer. ``m_axis_tlast_o`` is low with them. Every control
output is known from the first cycle of reset when the inputs are, even where
the flops start unknown (``pslverr_o`` follows the APB inputs and counts only
with ``pready_o``). The data, ``tkeep`` and ``tuser`` outputs of a stream port
carry no meaning while its ``tvalid`` is low. Reset clears everything,
slices in flight included, and the registers return to their reset values. A packet cut short by reset has
no ``tlast``; the start-of-packet flag on the next packet lets a sink that was
not reset discard it. After reset the first beat on ``s_axis`` must open a
record. All ports may be used from the first cycle in which the internal reset
is released (``pready_o`` high).
