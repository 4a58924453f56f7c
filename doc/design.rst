Akebia-EC design
================

The block is a macroblock pipeline on one clock. The ingress parses and checks
each record, resolves the neighbor state of each macroblock and writes the
macroblock into one of two store slots. The header writer and the residual
coder then read the slot and produce bits, and the assembler merges their
streams in syntax order, frames NAL units and applies emulation prevention.
Mode decision, motion vector prediction, transform and quantization are
upstream, so every value the coders need is in the records. We use that
everywhere: neighbor state, block statistics and code lengths are computed
ahead of the stage that needs them, and no unit ever waits on a decision of
its own.

.. code-block:: text

   s_axis --> akb_ingress --> akb_mb_store (2 slots) --+--> akb_hdr_writer -----cmd------+
   (256)         |   ^                                 |                                 v
                 v   |                                 +--> akb_res_router          akb_assembler --> m_axis (64)
              akb_neighbor                                   |  akb_cavlc ----res--^     \--> stat_axis
                                                             |  akb_cabac_bin           ^
                                                             |   -> akb_cabac_ctx       |
                                                             |   -> akb_cabac_bae --res-+
   APB4 <--> akb_regs <-- events from every unit

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``akb_ec``
     - Top level, reset synchronizer, unit wiring
   * - ``akb_ingress``
     - Record parsing and checking, slice contexts, macroblock address,
       block statistics, token streams, in three stages
       (``akb_ingress_classify``, ``akb_ingress_check``, ``akb_ingress_emit``)
   * - ``akb_mb_store``
     - Two slots: descriptor flops and a 64 x 256 RAM each
   * - ``akb_neighbor``
     - Top-edge state RAMs, left-edge flops, availability
   * - ``akb_hdr_writer``
     - Parameter sets, slice header, CAVLC macroblock layer, I_PCM samples;
       ``akb_hdr_writer_plan`` picks the syntax items of each token and
       ``akb_hdr_writer_field`` gives the value of each item
   * - ``akb_res_router``
     - Sends each slice's residual tokens to the coder of its entropy mode and
       merges the coders' words in slice order
   * - ``akb_cavlc``
     - CAVLC residual coder and its word packer
   * - ``akb_cabac_bin``, ``akb_cabac_res``
     - CABAC binarizer and context selector (macroblock layer, residual
       blocks) with the bin queue
   * - ``akb_cabac_ctx``
     - Context memory, initialization and forwarding
   * - ``akb_cabac_bae``
     - Two-bin binary arithmetic coder
   * - ``akb_assembler``
     - Splicing, NAL framing, emulation prevention, output, statistics; the
       front end (``akb_assembler_front``), the discard after an abort
       (``akb_assembler_discard``) and the ``cabac_zero_word`` count
       (``akb_assembler_pad``) are modules of their own
   * - ``akb_regs``
     - APB4 registers, error capture, counters, interrupt
   * - ``akb_fifo``, ``akb_ram_sp``, ``akb_rst_sync``
     - Primitives: FIFO with assertions, RAM wrapper, reset synchronizer
   * - ``akb_release_join``
     - Busy flags of entries that the header and residual paths both release,
       used by the store slots and the slice contexts

Shared definitions
------------------

Every record layout, token, command and word format is a packed struct in
``akb_pkg``, and the macroblock type tables (partition shapes, prediction
modes, Intra 16x16 patterns, the coded block pattern mapping) are functions
there, so all units read one copy. ``akb_assert.svh`` holds the assertion
macros.

Slice contexts
--------------

The ingress holds two slice contexts (``slice_ctx_t``), the descriptor beats
plus values derived once at intake (slice kind, IDR, PicSizeInMbs and
SliceQPY). Every token and slot names its context, so the next slice's
descriptor can be taken while the previous slice drains. A context is freed
when the header writer and the residual path have both consumed the slice's
terminal token (each raises a one-cycle release with the context index).

Store slots
-----------

A slot is a ``mb_desc_t`` in flops and a 64 x 256 single-port RAM that holds
the macroblock's beats at their beat index (header at 0). The descriptor holds
the decoded header, every motion vector difference, the TotalCoeff of every
block and the resolved left and top neighbor edges, so no consumer needs the
RAM except for levels and PCM samples. A slot is written by the ingress, then
read by the header writer (only an I_PCM slot's beats) and the residual path
(only a coded non-PCM slot's beats), so at most one consumer reads a slot's RAM
at a time. Each consumer releases a slot with a one-cycle pulse; the slot is
free once both have released it.

Skipped macroblocks carry no slot. They travel as skip tokens with their
address and the two CABAC ``mb_skip_flag`` condition flags, so a run of
skipped macroblocks moves at the ingress rate of one a cycle.

Token streams
-------------

The ingress sends two ordered token streams through FIFOs:

* to the header writer (``hdr_tok_t``): parameter-set start, entries, slice
  start, coded macroblock (slot), skipped macroblock and the terminal token;
* to the residual path (``res_tok_t``): slice start, coded macroblock (slot),
  skipped macroblock and the terminal token.

Each record ends with exactly one terminal token on each stream it uses (the
residual stream carries slices only). The terminal token has the abort flag
set when the ingress found an error. A slice start token is sent only after
both fixed descriptor beats have passed their checks. A descriptor that fails
them sends a reject token in its place (see below).

Header writer commands
----------------------

The header writer turns tokens into ``hdr_cmd_t`` commands: NAL start, bit
fields of 1 to 64 bits, alignment with zeros or ones, splice, macroblock mark,
NAL end and NAL abort. A splice hands the output to the residual stream up to
its next macroblock end marker (CAVLC) or flush marker (CABAC). Macroblock
fields are packed into dense 64-bit words, so a heavily partitioned B
macroblock costs about 30 commands rather than 80. The macroblock mark follows
each macroblock's last syntax element and drives the statistics; a mark with
the header bit set ends the slice header, so that the first macroblock's
count starts after it.

A short macroblock (the skip run, ``mb_type`` and ``coded_block_pattern`` of a
one-beat macroblock, for example) is coded in one cycle into one bits command
that also carries the splice and the mark as flags. The CAVLC coder answers an
empty macroblock with its end marker as it takes the token, and the assembler
takes the bits and opens the splice in one cycle and closes the splice and
makes the mark in the next, so such a macroblock costs two cycles in every
unit. The header writer takes tokens into a queue of its own and gives the
slot of a short CAVLC macroblock, or of any CABAC macroblock but I_PCM, back as
the token enters, so the two slots keep turning over while a slice header is
being written.

In a CABAC slice the header writer still sends one mark per macroblock. The
mark waits in the command queue during the splice and is taken together with
the arithmetic coder's end marker of the same macroblock, whose bit count it
carries into the statistics record; an assertion checks that the two
addresses match.

Residual stream
---------------

The coder sends ``res_word_t`` words: dense bit words, a macroblock end marker
for every coded macroblock that is not I_PCM (CAVLC), a PCM flush marker
(CABAC), exactly one terminal slice end marker per slice, and a non-terminal
error marker for a coder-detected error.

CABAC path
----------

The router hands a CABAC slice's tokens to the binarizer. The binarizer turns
every element into bins with their context index, two bins a word, and puts
markers for slice start, macroblock end, I_PCM and slice end between them. The
residual blocks come from ``akb_cabac_res``, which reads the slot's levels and
runs ahead of the macroblock-layer bins through a short queue, so element and
block boundaries cost no cycle. The context memory initializes its 307
contexts from the (m, n) tables when the slice-start marker reaches it, ten a
cycle, and then passes each bin on with its context state and the four
rangeLPS candidates, so the arithmetic coder only selects. Two bins on one
context in one word chain through the update in the same cycle, and a read of
a context written in the previous cycle takes the written value; a stall
freezes both stages so the forwarding stays exact. The arithmetic coder keeps
only the range update in its single-cycle loop; the low register, carry
resolution and the outstanding bits follow in later stages, and a long run of
outstanding bits drains at 64 bits a cycle while the coder stalls. The bits
that the resolving word writes after the run go out with the last part of the
run when both fit in 64 bits, and otherwise in one more cycle of their own.

The router moves between the two coders only when the coder it leaves is
idle, because they share the slot read port and the release strobes. A queue
of the coder of every slice in flight lets the merge take words in slice
order.

Abort protocol
--------------

Every slice ends with exactly one terminal token on the command stream (NAL
end or NAL abort) and one on the residual stream (slice end, with or without
the abort flag), whatever went wrong and however often. Coder errors use the
separate, non-terminal error marker. The assembler follows one rule: when it
meets an abort in either stream (NAL abort, an aborted slice end or an error
marker) it closes the packet with the abort flag and then discards each of the
two streams up to that slice's terminal token, whichever kind it is. A second
error in an aborted slice therefore finds the assembler already discarding and
still ends at the terminal tokens, so the next slice is untouched. A
parameter set has no residual stream, so its abort discards only commands.

Rejected descriptors
--------------------

A descriptor that fails a check in one of its two fixed beats opens no slice,
but it still owes the rate controller a slice record. Stage 2 of the ingress
therefore sends a reject token (``HTOK_REJECT``) with the descriptor's stream
tag on the header stream, where the slice start token would have gone. The
residual path never sees it. The header writer passes it on as a macroblock
mark with the reject bit set and the tag in ``data[15:8]``. The token streams
and the command queue keep their order, so the mark reaches the assembler
after the terminal command of every earlier record and before any command of
a later one.

The assembler takes the mark between packets like a macroblock mark. With
statistics on, it waits until the sideband is empty and every packet end has
left, then writes the slice record with ``rejected`` set and zero bytes and
macroblocks. The records of the slices before it have left by then, and the
marks and packet ends of later slices queue behind it, so the record leaves
in output order. The discard after an abort stops at the aborted slice's own
terminal command, so it never drops a reject mark. With statistics off the
mark is dropped.

Statistics records
------------------

The assembler writes a macroblock record at each mark and a slice record
(``stat_slice_t``) when the last beat of the packet leaves. The slice record
holds the length of the packet in bytes in 32 bits. We do not add up the
``tkeep`` bits beat by beat, because an adder between the beat queue and the
record made that path the slowest of the block. Instead the assembler counts
whole beats and reads the bytes of the last beat off its ``tkeep``. This works
because every beat before the last carries all eight bytes and the last
beat's ``tkeep`` is contiguous from bit 0. A second counter runs one beat
ahead and serves a full last beat, so the byte field is picked from two
registers with no carry chain. A 21-byte packet, for example, leaves as two
full beats and a last beat with ``tkeep`` 0x1F, and its record gives
2 x 8 + 5 bytes. Assertions in the assembler check both ``tkeep`` rules.

Neighbor store
--------------

The top-edge state (``nbr_edge_t``, 186 bits) of each column is kept in two
single-port RAMs banked on column parity, so the top read for macroblock k+1
and the bottom write of macroblock k fall in different banks. The exception is
the row wrap of an odd width, where the last column and column 0 are both
even. Column 0 is therefore never read from the RAM: its bottom edge is kept
in a flop word, which also serves a picture one macroblock wide, where every
macroblock is in column 0 and its top neighbor is the previous macroblock.
Availability is computed from the address, ``first_mb_in_slice`` and the width
(top available when ``mbAddr >= first_mb_in_slice + width``), so a slice that
starts mid-row sees its top neighbors in the previous slice as unavailable and
nothing is cleared between slices.

Reset
-----

``akb_rst_sync`` asserts the internal reset asynchronously and releases it two
edges after ``rst_ni`` rises, so every flop leaves reset on the same edge and
a port cannot accept a beat while the logic behind it is still in reset.

Timing
------

The clock is 480 MHz (2,083 ps). At the slow corner a 32-bit add takes about
1.1 ns, so a stage holds at most one wide add or two narrow ones. The ingress
computes statistics one beat a cycle in a two-stage pipeline. The CAVLC coder
speculates on the suffix length of the second level of a cycle. The assembler
splits its accumulator shift and its emulation-prevention compaction over
stages of their own.
