Akebia-RC interface specification
=================================

Akebia-RC chooses the quantizer of every picture and macroblock of up to 256
interleaved streams. A slice scheduler sends one request per slice and gets
the slice QP back. The pre-analysis sends one activity beat per macroblock and
gets one macroblock QP back. The entropy encoder (Akebia-EC, or any encoder
that writes the same records) returns the coded bits of every macroblock and
the bytes of every slice on the statistics input, and the block answers each
finished picture with a report. Software configures each stream through an
indirect window of the APB4 register block.

Each stream keeps a rate model in the log2 domain. The first slice of a
picture is planned: the block predicts the bits of the picture's macroblocks
from the model, aims at a target taken from the bit rate and the state of the
coded picture buffer (CPB), and turns the target into a base QP. Inside the
picture the QP of each basic unit is corrected from the bits that have come
back so far, and each macroblock QP adds an activity offset and a
region-of-interest offset to the basic-unit QP. When the last record of a
picture arrives, the CPB takes the picture's size and the model moves toward
what the picture really cost.

All arithmetic is integer and fixed in this document, so a reference model
that follows it gives the same decisions bit for bit.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_STREAMS``
     - 256
     - 1 to 256
     - Streams with a context; a stream number at or past it is an error
   * - ``SLICES_IN_FLIGHT``
     - 32
     - 4 to 64
     - Depth of the in-flight slice queue

Ports
-----

Everything runs on ``clk_i`` (480 MHz in ASAP7). Every stream port is AXI4-Stream
without ``tkeep``: a beat moves in a cycle where ``tvalid`` and ``tready`` are
both high, and a source holds its beat until it moves.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``req_axis_tdata_i``, ``_tvalid_i``, ``_tready_o``
     - in
     - 128
     - Slice requests
   * - ``sqp_axis_tdata_o``, ``_tvalid_o``, ``_tready_i``
     - out
     - 128
     - Slice QP responses, one per request, in request order
   * - ``act_axis_tdata_i``, ``_tlast_i``, ``_tvalid_i``, ``_tready_o``
     - in
     - 32
     - Activity beats, one per macroblock, ``tlast`` on a slice's last
   * - ``mbqp_axis_tdata_o``, ``_tlast_o``, ``_tvalid_o``, ``_tready_i``
     - out
     - 64
     - Macroblock QPs, one per activity beat, with its ``tlast``
   * - ``stat_axis_tdata_i``, ``_tvalid_i``, ``_tready_o``
     - in
     - 64
     - Statistics records of the encoder
   * - ``rpt_axis_tdata_o``, ``_tvalid_o``, ``_tready_i``
     - out
     - 256
     - Picture reports
   * - ``paddr_i`` [11:0], ``psel_i``, ``penable_i``, ``pwrite_i``,
       ``pwdata_i`` [31:0], ``pstrb_i`` [3:0], ``pprot_i`` [2:0]
     - in
     -
     - APB4 requester side
   * - ``prdata_o`` [31:0], ``pready_o``, ``pslverr_o``
     - out
     -
     - APB4 completer side
   * - ``irq_o``
     - out
     - 1
     - High while ``ERR & IRQ_EN`` is not zero

While ``CTRL.ENABLE`` is clear the three inputs ``req_axis``, ``act_axis`` and
``stat_axis`` hold ``tready`` low. The outputs keep draining.

Records
-------

Bit 0 is the least significant bit of ``tdata``. Fields marked zero are sent
as zero and ignored on input. QPs are 7-bit two's complement. Activity
logarithms (``pic_act``, the picture mean) are unsigned with 8 fraction bits.

Slice request (``req_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - ``stream``
   * - [9:8]
     - ``pic_type``: 0 I, 1 P, 2 B, 3 is an error
   * - [10]
     - ``idr``
   * - [11]
     - ``first_slice`` of its picture
   * - [12]
     - ``last_slice`` of its picture
   * - [13]
     - ``pic_act_valid``
   * - [26:14]
     - ``pic_act``, the picture's mean log2 activity from the pre-analysis
   * - [31:27]
     - zero
   * - [49:32]
     - ``pic_mbs``, macroblocks in the picture
   * - [59:50]
     - ``width_mbs``, picture width in macroblocks
   * - [63:60]
     - zero
   * - [81:64]
     - ``first_mb``, address of the slice's first macroblock
   * - [99:82]
     - ``slice_mbs``, macroblocks in the slice
   * - [127:100]
     - ``extra_bits``, bits the host sends with the picture outside its slices
       (parameter sets, SEI, access unit delimiter)

Only the first slice's ``pic_type``, ``idr``, ``pic_act_valid``, ``pic_act``,
``pic_mbs``, ``width_mbs`` and ``extra_bits`` are used. Later slices of the picture must
repeat them, but the block does not check the repeat.

Slice QP response (``sqp_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [6:0]
     - ``qp``, the slice QP
   * - [7]
     - ``error``
   * - [11:8]
     - ``err_code``: the ERR bit number plus one, or 0
   * - [12]
     - ``first_slice``, copied from the request
   * - [13]
     - ``planned``: a first slice without error, whose QP a picture plan gave
   * - [14]
     - ``unmet``: the plan could not meet a CPB bound inside the QP range
   * - [15]
     - zero
   * - [17:16]
     - ``pic_type`` of the picture (of the request for an error slice)
   * - [19:18]
     - ``pic_seq``, the stream's picture number modulo 4
   * - [23:20]
     - zero
   * - [31:24]
     - ``stream``
   * - [63:32]
     - ``position`` of the decision that gave the QP
   * - [79:64]
     - ``cfg_gen`` that the picture's plan read
   * - [95:80]
     - ``completions``: picture completions of the stream that the plan's
       model state includes
   * - [127:96]
     - ``target``: the picture target T, in bits

The slice QP is the QP of the slice's first basic unit. For a first slice it
is the plan's base QP and ``position`` is the plan's position. For a later
slice it is the result of the basic-unit decision at the slice start, and
``position`` is that decision's snapshot position; ``cfg_gen``,
``completions``, ``target`` and ``unmet`` repeat the picture's plan. For an
error slice ``qp`` is as the section on errors says, and ``pic_seq``,
``position``, ``cfg_gen``, ``completions``, ``target``, ``unmet`` and
``planned`` are zero.

Activity beat (``act_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - ``activity``, unsigned (for example a variance measure)
   * - [17:16]
     - ``roi_mode``: 0 none, 1 offset, 2 absolute QP, 3 as 0
   * - [24:18]
     - ``roi_qp``: the offset or the absolute QP
   * - [31:25]
     - zero

Activity beats belong to the slices in request order, and ``tlast`` marks the
last beat of each slice.

Macroblock QP (``mbqp_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [6:0]
     - ``qp``, the macroblock QP
   * - [7]
     - ``bu_start``: the first macroblock of a basic unit
   * - [8]
     - ``error``: the macroblock belongs to an error slice
   * - [15:9]
     - ``bu_qp``, the QP of the macroblock's basic unit
   * - [23:16]
     - ``stream``
   * - [55:24]
     - ``position`` of the decision that set ``bu_qp``
   * - [56]
     - ``guard``: the CPB guard decided ``bu_qp``
   * - [57]
     - ``guard_unmet``: the guard could not bring the projection under the
       upper bound inside the QP range
   * - [63:58]
     - zero

Every beat of a basic unit carries the same ``bu_qp``, ``position``,
``guard`` and ``guard_unmet``. ``mbqp_axis_tlast_o`` copies the activity
beat's ``tlast``.

Statistics records (``stat_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input takes the records of the Akebia-EC statistics sideband as they are.

.. list-table:: Macroblock record
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - kind = 1
   * - [9:2]
     - stream
   * - [27:10]
     - macroblock address
   * - [47:28]
     - coded bits
   * - [48]
     - skipped (not used)

.. list-table:: Slice record
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - kind = 2
   * - [9:2]
     - stream
   * - [10]
     - aborted
   * - [11]
     - rejected: the encoder rejected the slice's descriptor, and bytes and
       macroblocks are zero
   * - [43:12]
     - bytes of the packet, start code and emulation-prevention bytes included
   * - [61:44]
     - macroblocks sent with a macroblock record

A record of kind 0 or 3 is stray (see the feedback rules).

Picture report (``rpt_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - ``stream``
   * - [9:8]
     - ``pic_type``
   * - [10]
     - ``lost``: completed without statistics (lost, abandoned or flushed slice)
   * - [11]
     - ``invalid``: a slice record's macroblock count differed
   * - [12]
     - ``aborted``: a slice of the picture was aborted
   * - [13]
     - ``underflow``: the picture did not fit the CPB at its removal
   * - [14]
     - ``updated``: the model of the picture type was updated
   * - [15]
     - zero
   * - [31:16]
     - ``cfg_gen`` that the completion read
   * - [63:32]
     - ``position``: records taken when the completion job was made, counting
       the record that made it (a job made by an abandoned head counts the
       records taken so far)
   * - [95:64]
     - ``pic_bits``, the size S charged to the CPB, saturated to 32 bits
   * - [127:96]
     - ``mb_bits``, the sum of the picture's macroblock bits
   * - [159:128]
     - ``target`` T of the picture's plan
   * - [191:160]
     - ``stuffing`` bits the host must add (CBR)
   * - [231:192]
     - ``cpb``, CPB fullness after the picture, two's complement
   * - [246:232]
     - ``mean_qp``, the picture's mean macroblock QP with 8 fraction bits,
       two's complement
   * - [255:247]
     - zero

Streams and pictures
--------------------

A stream is configured by COMMIT (see the registers) and is enabled while its
configuration has ``enable`` set. The first slice of a picture opens it and
its last slice closes it (a slice with both flags is a whole picture). Slices
of one picture come in order and are not interleaved with other pictures of
the same stream. Slices of different streams interleave freely. The block
numbers each stream's pictures with a 2-bit ``pic_seq`` that counts first
slices without error.

A picture is *in flight* from the dispatch of its first slice until its
completion job has been made by the feedback side. A stream may have two
pictures in flight. A first slice of a stream that already has two waits in
the request unit, before its plan, until the older one completes, and every
later request waits behind it.

The in-flight slice queue holds ``SLICES_IN_FLIGHT`` slices that have been
dispatched and not yet retired by the feedback side. When it is full the next
request waits.

Integration rule. The encoder must be able to return the statistics of a
slice, and the pre-analysis the activity of a slice, without the QP of any
later slice. Both waits above are released only by statistics of slices whose
QPs were all issued, so a pipeline that keeps this rule cannot deadlock.

Slice issue
-----------

Requests are taken one at a time. The request unit checks the request,
waits if the stream already has two pictures in flight, runs the plan of a
first slice (or a constant-QP lookup for an error slice), pushes the slice's
entry into the in-flight queue and dispatches it to the issue side. The next
request is checked and planned while the macroblocks of earlier slices are
still issuing.

Basic units. The macroblocks of a picture are counted in dispatch order,
``m = 0, 1, 2 ...`` over the picture's slices. A basic unit starts at each
slice's first macroblock and at every ``m`` that is a multiple of
``bu_size``; it ends at the next start or at the slice end. With ``bu_size``
zero, basic units start only at slice starts. When the picture's plan was
made in CBR or VBR, a basic unit also starts at every ``m`` that is a
multiple of ``G = max(width_mbs, 32)`` (a macroblock row, or 32 macroblocks
in a narrow picture) and is not already a start. Such a start is a *guard
start*: its decision applies only the CPB guard, so the upper bound is
watched at least once every ``G`` macroblocks, whatever ``bu_size`` is.
The first basic unit of a picture
takes the base QP. Every other basic unit starts with a decision: it takes a
snapshot of the feedback side and computes its QP from the previous basic
unit's QP, as given below. Decisions are made in order, and may run ahead of
the activity beats, so a snapshot can be taken before the macroblocks before
it have been issued; the reported position says when.

Macroblock QPs. Each activity beat of a slice gets one QP beat, in order.
The beat's basic unit is the one that covers its index in the slice. Beats
past ``slice_mbs`` take the slice's last basic unit, and when ``tlast`` comes
early the slice's remaining basic units are dropped. A dropped basic unit was
still decided, and the next one chains from its QP.

Snapshots. A snapshot of picture P of stream s returns ``position``, the
number of statistics records accepted on ``stat_axis`` whose effects are
complete, ``bits``, the sum of the coded bits of every macroblock record
among those that matched a slice of P, less the macroblock bits of P's slices
that were retired as aborted or lost, saturated to 32 bits, and ``mbs``, the
number of those macroblock records, counted the same way. All three come from
one cycle.

Feedback
--------

The feedback unit takes one record per cycle and pairs it with the in-flight
queue. The queue's oldest entry is the head.

- An entry marked abandoned (by ABANDON or FLUSH_ALL) is retired as lost as
  soon as it is the head, without waiting for a record. Records that fit no
  entry can still be dropped before an abandoned head retires, and its job's
  position counts them.
- A macroblock record fits an entry when the streams are equal and
  ``first_mb <= address < first_mb + slice_mbs``. A slice record fits an
  entry when the streams are equal. An abandoned entry and a synthetic entry
  fit no record.
- A record that fits the head is taken by the head. A record that does not
  fit the head but fits a later entry retires every entry before the first
  such entry as lost, and is then taken by it. A record that fits no entry,
  and every record of kind 0 or 3, is dropped as stray (error STAT_STRAY).
- A macroblock record taken by a slice adds its bits to the slice's sum.
- A slice record taken by a slice retires it. An error slice's records are
  dropped without effect. Otherwise the slice's bytes go into its picture's
  byte sum. An aborted slice (error STAT_ABORTED) flags its picture aborted
  and its macroblock bits are dropped. A slice record with ``rejected`` set
  is taken exactly as if ``aborted`` were set as well (Akebia-EC sends it
  with zero bytes and macroblocks). A slice record that is not aborted and
  whose macroblock count differs from ``slice_mbs`` flags the picture invalid
  (error STAT_MBCOUNT); its bits still count.
- Retiring a slice as lost (error STAT_LOST, counted in CNT_LOST) flags its
  picture lost and drops its sums; an error slice retired as lost sets the
  error and counts too. A synthetic entry (see ABANDON) is retired the same
  way, without the count or the error.
- Retiring the last slice of a picture, in any of these ways, makes the
  picture's completion job: its sums, its flags, and the picture's issue
  sums (macroblocks, QP sum), which travel from the issue side with the last
  slice. Error slices belong to no picture and make no job.
- Retiring the first slice of a picture starts the picture's sums from zero.

Effects of a record, including every retirement and completion job it
causes, are complete together, so a snapshot or a plan sees all of them or
none. A retirement by ABANDON or FLUSH_ALL takes no record, so it keeps the
position of the records before it. A plan or a snapshot sees it if it starts
after the retirement. The feedback unit stalls ``stat_axis`` only while it
retires entries as lost, while the completion-job queue is full, while a last
slice's issue sums have not arrived, and for table access when a picture has
fewer than 64 macroblocks.

Rate model
----------

Notation
~~~~~~~~

Every quantity is an integer. ``>>`` on a signed value is an arithmetic shift
(it rounds toward minus infinity) and ``/`` is division rounded toward minus
infinity. ``clamp(x, lo, hi)`` is ``min(max(x, lo), hi)``. A "log" value is
log2 with 8 fraction bits.

``LOG2(x)`` takes an unsigned x of up to 40 bits; x = 0 counts as 1. With p
the position of x's most significant one::

    idx  = (p >= 6) ? (x >> (p - 6)) & 63 : (x << (6 - p)) & 63
    LOG2 = 256 * p + LOG2_TABLE[idx]

``EXP2(y)`` takes a signed log value and gives an unsigned 32-bit value::

    y < 0          : 0
    y >> 8 >= 32   : 2^32 - 1
    otherwise      : min((EXP2_TABLE[(y & 255) >> 2] << (y >> 8)) >> 14, 2^32 - 1)

``LOG2_TABLE[i] = round(256 * log2(1 + i / 64))`` and
``EXP2_TABLE[i] = round(16384 * 2^(i / 64))`` for i = 0 to 63, rounding half
up. ``rtl/gen/rc_tables.py`` writes both tables for the RTL and the model.

``DIVR(a, b)`` for b > 0 is ``clamp((2 * a + b) / (2 * b), -128, 127)``, the
quotient rounded half up and saturated. ``DIVC(a, b)`` for b > 0 is
``clamp((a + b - 1) / b, -128, 127)``, the quotient rounded up and saturated.

The QP clip range of a picture of type t is ``lo = max(qp_min[t], -QpBdOffsetY)``,
``hi = max(min(qp_max[t], 51), lo)`` and ``clip(q) = clamp(q, lo, hi)``.
QpBdOffsetY is 0, 6 and 12 for ``bit_depth`` 0, 1 and 2 (3 counts as 2).
``alpha`` below is ``max(cfg alpha, 64)``.

Stream state
~~~~~~~~~~~~

The context engine keeps per stream, for each picture type t: the complexity
``L[t]`` and its flag ``Lv[t]`` (seeded), the activity ``A[t]`` and ``Av[t]``,
the last base QP ``lastqp[t]`` and ``lastv[t]``, the smoothed non-macroblock
bits ``NM[t]`` and ``NMv[t]``; for I and B, the offset ``D[t]`` of their
complexity to the P complexity and its flag ``Dv[t]``; and for the stream:
CPB fullness ``cpb``, the VBR debt ``debt`` (both signed, saturated to 40
bits), the completion count ``ncomp`` (16 bits, wrapping), and up to two
slots of pictures in flight, each with the picture's target T, type,
``extra_bits``, ``pic_act_valid`` and ``pic_act``. Stored values saturate:
``L`` to 20 bits signed, ``D`` to 16 bits signed, ``NM`` to 32 bits unsigned,
``cpb`` and ``debt`` to 40 bits signed. Sums on the feedback side (bits,
bytes) saturate to 32 bits.

I and B pictures come far less often than P pictures, so their own models
go stale while the content drifts or cuts. Once a P model exists they follow
its moves at the offset they last had to it::

    BASE(t) = (t is I or B) and Dv[t] and Lv[P] ? sat20(L[P] + D[t]) : L[t]

A stream's state is *fresh* after its first COMMIT and after each INIT. The
first plan or completion job that sees it fresh starts from all flags clear,
``cpb = cpb_init``, ``debt = 0``, ``ncomp = 0`` and no slots.

Plan
~~~~

A plan runs for a first slice without request error. It reads the stream's
configuration (its generation is reported as ``cfg_gen``) and state. A stream
whose configuration has ``enable`` clear is answered as an error slice with
REQ_DISABLED. Otherwise, for type t::

    if mode == CQP (or the reserved mode 3):
        qp = clip(qp_const[t]); T = 0; unmet = 0
    else:
        R    = rate_bits; B = cpb_size
        Rarr = (mode == VBR) ? peak_bits : rate_bits
        k    = number of slots; Tin = sum of PROJ(slot) over the slots
        F    = cpb - Tin + k * Rarr
        if mode == VBR: F = min(F, B)
        dev  = (mode == CBR) ? F - (B >> 1) : -(debt + Tin - k * R)
        rel  = (dev == 0) ? 0 : min(EXP2(LOG2(|dev|) - LOG2(B) + 2048), 256)
        if dev < 0: rel = -rel
        lt   = LOG2(R) + ratio[t] + ((gain * rel) >> 8)
        T    = EXP2(lt)
        Lc   = BASE(t)
        if pic_act_valid and Av[t]: Lc = Lc + ((act_weight * (pic_act - A[t])) >> 8)
        nm   = NMv[t] ? NM[t] : 0
        Tmb  = max(T - extra_bits - nm, tmin, 1)
        Umb  = F - (B >> 3) - extra_bits - nm          (upper bound, signed)
        Lmb  = F + R - B - extra_bits - nm             (lower bound, CBR only)
        QPFOR(X) = 4 + DIVR(6 * (Lc - LOG2(X)), alpha)
        if not Lv[t]:
            qp = clip(qp_init[t]); unmet = 0
        else:
            q = QPFOR(Tmb)
            if not idr and lastv[t]:
                q = clamp(q, lastqp[t] - max_dqp, lastqp[t] + max_dqp)
            if mode == CBR and Lmb > 0: q = min(q, QPFOR(Lmb))
            qlo = (Umb > 0) ? QPFOR(Umb) : 51
            q = max(q, qlo)
            qp = clip(q)
            unmet = (qp < qlo) or (mode == CBR and Lmb > 0 and qp > QPFOR(Lmb))
    lastqp[t] = qp; lastv[t] = 1
    Tbu  = (Umb > 0) ? min(Tmb, Umb) : Tmb
    LP   = Lv[t] ? sat20(Lc - ((alpha * (((qp - 4) * 683) >> 4)) >> 8)) : LOG2(Tbu)
    push a slot {T, t, extra_bits, pic_act_valid, pic_act, LOG2(Tbu), pic_mbs}

A picture in flight counts at its projection, not at its target. With
``bits`` and ``mbs`` the snapshot of the slot's picture taken at the plan's
position, and ``ts`` the slot's type::

    rem   = slot pic_mbs - mbs
    share = (rem > 0) ? EXP2(slot LOG2(Tbu) + LOG2(rem) - LOG2(slot pic_mbs)) : 0
    PROJ  = lost ? slot T : bits + share + slot extra_bits + (NMv[ts] ? NM[ts] : 0)

where ``lost`` says that a slice of the slot's picture has been retired as
lost by the plan's position, so its completion will charge T.

The projection is the macroblock bits that have come back, plus the slot's
share of the target for the macroblocks that have not, plus the overhead that
the completion will charge, estimated by the type's non-macroblock bits as
the plan's state holds them. It may be below the slot's T, because a picture
that comes back cheap leaves that CPB to the next one, and it is above T as
soon as the returned bits run over their share. A picture that overshoots
therefore pulls the next plan's QP up while it is still coming back, and a
plan made just before its completion sees nearly the same fill as one made
just after. In CQP the slot's ``LOG2(Tbu)`` is 0. The two-picture wait makes
``k`` at most one at a plan, so a plan needs one snapshot.

``Tbu`` is the macroblock share that the issue side steers the picture to.
When the upper bound is below ``Tmb`` the base QP was raised to meet the
bound, and steering back to ``Tmb`` would undo it. ``LP`` is the model's
prediction of the picture's macroblock bits at the QP it was given, which
differs from ``LOG2(Tmb)`` whenever the change limit, a bound or the QP range
moved the QP.

The change limit comes before the CPB bounds, so a scene cut cannot drain the
CPB, and the QP range comes last and always wins. An ``unmet`` plan sets
ERR BOUND_UNMET. The plan gives the issue side ``qp``, T, ``LOG2(Tbu)``,
``LP``, ``LOG2(pic_mbs)``, ``Umb``, ``alpha``, the clip range, its mode and
the basic-unit and AQ settings. In CQP, ``Tmb`` and ``Tbu`` are 1, ``LP`` is 0
and ``Umb`` is 0.

A plan reports ``position``, the feedback position at which it read the
state and took the snapshot of its picture in flight, and ``completions``,
the stream's ``ncomp``. Completion jobs run
before plans, and a plan starts only in a cycle where every completion job
made by the first ``position`` records has been applied and none made by a
later record has, and where no entry marked abandoned waits at the head of
the in-flight queue. The ``ncomp`` it reports names exactly the completions its
state includes.

Basic-unit decision
~~~~~~~~~~~~~~~~~~~

At a basic-unit start other than the picture's first macroblock, with ``qc``
the previous basic unit's QP, ``qb`` the base QP, ``bits`` and ``mbs`` the
snapshot, and the mode, ``Tbu``, ``LP``, ``Umb`` and ``alpha`` of the
picture's plan::

    guard = 0; unmet = 0
    if mode is CQP or reserved:
        q = qc
    else:
        rem  = max(pic_mbs - mbs, 1)
        d    = ((qc - qb) * 683) >> 4
        ls0  = LOG2(Tbu) + LOG2(rem) - LOG2(pic_mbs)
        proj = bits + EXP2(ls0 - ((alpha * d) >> 8))
        lp   = LOG2(proj)
        le   = LP - LOG2(pic_mbs)
        if mbs >= width_mbs: le = max(le, LOG2(bits) - LOG2(mbs))
        lg0  = le + LOG2(rem)
        gproj = bits + EXP2(lg0 - ((alpha * d) >> 8))
        if gproj > Umb:                     (the CPB guard)
            guard = 1
            room  = Umb - bits
            if room <= 0: q = 51
            else:         q = max(qb + DIVC(6 * (lg0 - LOG2(room)), alpha), qc + 1)
            unmet = (room <= 0) or (q > hi)
        else if guard start:                q = qc
        else if lp > LOG2(Tbu) + bu_tol:    q = qc + bu_step
        else if lp < LOG2(Tbu) - bu_tol:    q = qc - bu_step
        else:                               q = qc
        q = clip(q)

The projection ``proj`` of the tolerance steps counts every macroblock whose
record has not come back, issued or not, at its share of ``Tbu`` scaled to
the current QP. Counting only the macroblocks not yet issued would take the
ones still in the encoder as free, and with the usual feedback delay every
decision would then step the QP down. ``proj`` and ``gproj`` are kept to 40
bits, and ``q`` is formed without wrapping before the clip.

The guard projects the remaining macroblocks at the larger of two rates per
macroblock: the model's prediction at the base QP, and, once a row's worth of
records has come back, the rate those records show (taken as a rate at the
base QP). A picture whose content outruns the model is caught as soon as its
first row is back, and a plan whose QP a bound or limit moved is not mistaken
for an overshoot. The guard then solves for the QP at which the projection
meets the upper bound, in the log domain as the plan solves its bounds,
rounding up: the remaining share at QP ``q`` is
``EXP2(lg0 - alpha * log2(qstep(q) / qstep(qb)))``, and it must not exceed
``room``. It moves the QP up by at least one, so a projection that stays over
the bound after rounding keeps rising at the next decision. With ``room`` at
zero or below, or a solution above ``hi``, the QP range wins and the decision
is unmet: it sets ERR BOUND_UNMET with the stream, and the basic unit's QP
beats carry ``guard_unmet``. ``Umb`` is signed, so a plan whose upper bound
was already below zero sends every later decision of the picture to ``hi``.
The beats of an error slice and of a CQP picture carry ``guard`` and
``guard_unmet`` clear. The beats of an error slice carry ``position`` 0 and
``bu_start`` on the first beat only. A decision takes at most 16 cycles.

For example, take a CBR I picture of 8,160 macroblocks (1920x1080, 120 a row)
with basic units off, ``Tmb`` and ``Tbu`` of 400,000 bits at ``qb`` 30 with
``LP = LOG2(400000) = 4762``, ``alpha`` 256 and ``Umb`` of 900,000 bits,
whose content is three times what the model expects (147 bits a macroblock),
and let the records come back 600 macroblocks behind the QPs. The guard
starts of rows 1 to 5 see no record, so
``le = 4762 - LOG2(8160) = 4762 - 3325 = 1437``, ``gproj`` is
``EXP2(4762) = 395,616`` and nothing changes. At row 6 the records of 120
macroblocks hold 17,647 bits, ``le`` becomes
``LOG2(17647) - LOG2(120) = 1838``, ``lg0 = 1838 + LOG2(8040) = 5157``, and
``gproj = 17647 + EXP2(5157)`` is about 1,174,000. ``room`` is 882,353 with
``LOG2(room) = 5054``, so ``q = max(30 + DIVC(618, 256), 31) = 33``.

Macroblock QP
~~~~~~~~~~~~~

For a macroblock of a slice without error, with ``qu`` its basic-unit QP::

    la = LOG2(activity)
    if aq_strength == 0 or no mean: off = 0
    else: off = clamp((aq_strength * (la - mean) + 2048) >> 12, -aq_limit, aq_limit)
    roi_mode 2:      q = roi_qp
    roi_mode 1:      q = qu + off + roi_qp
    roi_mode 0 or 3: q = qu + off
    qp = clip(q)

The mean is the request's ``pic_act`` when the first slice carried it. Else
it is the mean of the stream's previous picture, which is fully issued before
this picture's first macroblock. There is no mean for the first picture after
a fresh state when the request carries none. After the last slice of a
picture (without error) the issue side stores that picture's mean as
``EXP2(LOG2(act_sum) - LOG2(mbs))``, where ``act_sum`` is the sum of ``la``
and ``mbs`` the count of its activity beats.

The issue side sums ``qp`` and counts beats over a picture's slices; the sums
travel with the last slice to the completion job. Every macroblock of an
error slice gets the slice QP and is not summed.

Completion
~~~~~~~~~~

A completion job pops the stream's oldest slot (with no slot it uses T = 0,
type I and no extra bits) and adds one to ``ncomp``. With ``bytes`` the
picture's byte sum, ``mb_bits`` its macroblock-bit sum and ``mbs``, ``qp_sum``
its issue sums::

    S = lost ? T : 8 * bytes + extra_bits
    mode CBR:
        under = S > cpb
        F1 = cpb - S + rate_bits
        stuffing = max(F1 - cpb_size, 0); cpb = F1 - stuffing
    mode VBR:
        under = S > cpb
        cpb = min(cpb - S + peak_bits, cpb_size); stuffing = 0
        debt = debt - (debt >> vbr_decay) + (S - rate_bits)
    mode CQP, reserved: under = 0, stuffing = 0, nothing else changes
    updated = mode is CBR or VBR, and not lost, invalid or aborted, and mbs > 0
    if updated:
        nonmb = max(8 * bytes - mb_bits, 0)
        NM[t] = NMv[t] ? NM[t] + ((nonmb - NM[t]) >> 2) : nonmb; NMv[t] = 1
        meanq = (256 * (qp_sum + 12 * mbs)) / mbs - 3072
        ql    = ((meanq - 1024) * 683) >> 12
        Lobs  = LOG2(mb_bits) + ((alpha * ql) >> 8)
        Lb    = BASE(t)
        if slot pic_act_valid and Av[t]: Lb = Lb + ((act_weight * (pic_act - A[t])) >> 8)
        L[t]  = Lv[t] ? Lb + ((smooth * clamp(Lobs - Lb, -256, 256)) >> 8) : Lobs; Lv[t] = 1
        if slot pic_act_valid: A[t] = pic_act; Av[t] = 1
        if t is I or B and Lv[P]: D[t] = sat16(L[t] - L[P]); Dv[t] = 1

One update moves the model by at most one octave (256) before the smoothing
weight. A picture whose macroblocks were nearly all skipped costs far fewer
bits than its QP predicts, and without the limit it would pull the model down
so far that the next pictures of the type overshoot their targets several
times over.

``mean_qp`` in the report is ``meanq`` when ``mbs > 0`` and 0 otherwise. An
underflow sets ERR CPB_UNDERFLOW and counts in CNT_UNDERFLOWS; a completion
with stuffing counts in CNT_OVERFLOWS and adds the stuffing to CNT_STUFFING.
The report leaves after the state is written.

Errors
------

No error stops the block or changes another stream's state. Each error sets
its ERR bit. ERR_FIRST holds the first error since ERR was last all zero; of
errors found in one cycle, the lowest bit wins.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Cause and outcome
   * - 0
     - REQ_STREAM
     - ``stream >= NUM_STREAMS``. Error slice with QP 26.
   * - 1
     - REQ_DISABLED
     - A first slice of a stream never committed since reset (QP 26) or whose
       configuration has ``enable`` clear (QP ``clip(qp_const[t])``). Error
       slice.
   * - 2
     - REQ_TYPE
     - ``pic_type`` 3. Error slice with QP 26.
   * - 3
     - REQ_RANGE
     - ``pic_mbs``, ``slice_mbs`` or ``width_mbs`` is zero,
       ``width_mbs > pic_mbs``, or ``first_mb + slice_mbs > pic_mbs``. Error
       slice with ``clip(qp_const[t])`` (QP 26 for a stream never committed).
   * - 4
     - REQ_ORDER
     - A later slice while the stream has no open picture, or a first slice
       while it has one. Error slice as for REQ_RANGE.
   * - 5
     - ACT_COUNT
     - A slice's activity beats end before ``slice_mbs`` beats, or do not end
       at ``slice_mbs``. The slice's QP beats still mirror its activity beats.
   * - 6
     - STAT_LOST
     - A slice retired as lost by the matching rule or by a command.
   * - 7
     - STAT_STRAY
     - A record that fits no in-flight slice, or of kind 0 or 3. Dropped.
   * - 8
     - STAT_MBCOUNT
     - A slice record's macroblock count differs from ``slice_mbs``.
   * - 9
     - STAT_ABORTED
     - An aborted slice record.
   * - 10
     - CMD_REFUSED
     - A command refused with PSLVERR.
   * - 11
     - CPB_UNDERFLOW
     - A completion found the picture larger than the CPB fullness.
   * - 12
     - BOUND_UNMET
     - A plan could not meet a CPB bound inside the QP range, or a CPB guard
       decision could not bring its projection under the upper bound.

A request is checked in the order REQ_STREAM, REQ_TYPE, REQ_RANGE, REQ_ORDER,
REQ_DISABLED, and only the first error found is reported and set. An error
slice opens or closes no picture, gets no plan, and enters the in-flight queue
so that its records are matched and dropped. Its macroblocks get the slice QP.

Registers
---------

Addresses are byte addresses of 32-bit registers. Ordinary registers complete
in the access phase with no wait states. Bits that the table gives no field
read as zero and ignore writes. An access to an address not in the
table or not a multiple of four completes with ``pslverr_o`` and has no
effect; a write updates only the bytes whose ``pstrb_i`` bit is set;
``pprot_i`` is ignored; a write to a read-only register is ignored.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - 0x000
     - ID
     - RO
     - 0x414B5243
   * - 0x004
     - VERSION
     - RO
     - 0x00010001 (release 1.0.1)
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE (reset 0)
   * - 0x00C
     - STATUS
     - RO
     - [0] IDLE: no request, slice, macroblock, record, job or report in the
       block; [1] the in-flight queue is empty; [2] it is full; [15:8] its
       count
   * - 0x010
     - ERR
     - W1C
     - Sticky error bits, table above
   * - 0x014
     - ERR_FIRST
     - RO
     - [3:0] bit number plus one, [15:8] stream, [31] valid
   * - 0x018
     - IRQ_EN
     - RW
     - Interrupt enable per ERR bit (reset 0)
   * - 0x01C
     - PARAMS
     - RO
     - [8:0] NUM_STREAMS, [22:16] SLICES_IN_FLIGHT
   * - 0x020
     - CMD
     - RW
     - Write: [2:0] op, [15:8] stream; the write waits until the command is
       done. Read: the last command's op and stream, [16] refused
   * - 0x024
     - CFG_GEN
     - RO
     - [15:0] generation of the stream read by the last READ
   * - 0x040 to 0x06C
     - CFG0 to CFG11
     - RW
     - Staging window of one stream's configuration
   * - 0x080
     - CNT_REQUESTS
     - RW
     - Request beats taken
   * - 0x084
     - CNT_PICTURES
     - RW
     - Picture reports sent
   * - 0x088
     - CNT_RECORDS
     - RW
     - Statistics records taken
   * - 0x08C
     - CNT_LOST
     - RW
     - Slices retired as lost, synthetic entries excluded
   * - 0x090
     - CNT_UNDERFLOWS
     - RW
     - Completions with an underflow
   * - 0x094
     - CNT_OVERFLOWS
     - RW
     - Completions with stuffing
   * - 0x098
     - CNT_STUFFING
     - RW
     - Stuffing bits, summed

Counters are 32 bits and wrap. A write sets a counter's value (strobed bytes
only), so a test can start one near its wrap. CNT_REQUESTS, CNT_PICTURES
and CNT_RECORDS count the handshakes on ``req_axis``, ``rpt_axis`` and
``stat_axis``. Every event is registered before it counts, so a port event is
counted in the cycle after it, and a read in the cycle of the event or in the
next still returns the count without it. An event at the port in the cycle of
a write's access phase or later counts after the write, and one in the cycle
before is overwritten.

ERR_FIRST clears when a write leaves ERR all zero. When a W1C write clears
every set bit in the cycle a new error sets, ERR_FIRST takes the new error.

Stream configuration
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - CFG0
     - [0], [2:1], [4:3], [7:5], [15:8], [31:16]
     - ``enable``; ``mode`` (0 CQP, 1 CBR, 2 VBR, 3 as CQP); ``bit_depth``
       (0 8-bit, 1 9-bit, 2 10-bit); ``bu_step``; ``bu_tol`` (log);
       ``bu_size`` (macroblocks, 0 for none)
   * - CFG1
     - [31:0]
     - ``rate_bits``: bits per picture interval
   * - CFG2
     - [31:0]
     - ``peak_bits``: VBR peak bits per picture interval
   * - CFG3
     - [31:0]
     - ``cpb_size`` in bits
   * - CFG4
     - [31:0]
     - ``cpb_init``: CPB fullness before the first picture
   * - CFG5
     - [23:0], [29:24]
     - ``tmin``: least macroblock share; ``max_dqp``: largest base-QP change
   * - CFG6
     - [11:0], [23:12]
     - ``ratio[I]``, ``ratio[P]``: signed logs of each type's size against the
       interval
   * - CFG7
     - [11:0], [21:12], [30:22]
     - ``ratio[B]``; ``alpha``, the model slope with 8 fraction bits;
       ``smooth``, the update weight over 256
   * - CFG8
     - [8:0], [17:9], [23:18], [27:24], [31:28]
     - ``act_weight`` over 256; ``gain`` over 256; ``aq_strength`` with 4
       fraction bits; ``aq_limit``; ``vbr_decay`` shift
   * - CFG9, CFG10, CFG11
     - [6:0], [14:8], [22:16], [30:24]
     - I, P and B: ``qp_min``, ``qp_max``, ``qp_const``, ``qp_init``
       (signed)

Commands
~~~~~~~~

A write to CMD runs one command on one stream and holds ``pready_o`` low
until it is done. The op and stream are the strobed bytes of the write over
the last command's values. A refused command completes with ``pslverr_o``,
sets ERR CMD_REFUSED (with the command's stream in ERR_FIRST) and changes
nothing. Every command with ``stream >= NUM_STREAMS``, and ops 0, 6 and 7, are
refused.

.. list-table::
   :header-rows: 1

   * - Op
     - Name
     - Effect
   * - 1
     - COMMIT
     - Writes CFG0 to CFG11 to the stream and adds one to its generation
       (the first commit after reset gives generation 1 and makes the state
       fresh). Never refused for a busy stream: a plan reads the configuration
       once, so the change takes effect at the stream's next picture.
   * - 2
     - INIT
     - Makes the stream's state fresh. Refused while the stream is busy: it
       has an open picture or a picture in flight, or the request unit holds
       a request of it. Also refused for a stream never committed.
   * - 3
     - ABANDON
     - Marks every in-flight entry of the stream abandoned and, if the stream
       has an open picture, closes it with a synthetic last-slice entry. The
       slices retire as lost and their pictures complete flagged lost. A
       picture closed by a synthetic entry has no issue sums (its job has no
       macroblocks and a zero QP sum), and no mean is stored for it.
   * - 4
     - FLUSH_ALL
     - ABANDON for every stream.
   * - 5
     - READ
     - Copies the stream's configuration to CFG0 to CFG11 and its generation
       to CFG_GEN. Refused for a stream never committed.

COMMIT, INIT and READ complete within 16 cycles of the access. ABANDON and
FLUSH_ALL first wait until a request that the request unit has checked is
dispatched (a first slice still waiting for its plan or for the two-picture
rule does not hold them), then mark and close. While they run, ``req_axis``
takes no request. Entries of a slice still issuing are marked too; they
retire once their last QP and sums are out. A request taken after the command
is not affected. For a request that was taken before the command and has not
had its slice QP response yet, the order is free: it can be dispatched before
the marks (and be marked) or after them (and not be marked), depending on
whether its plan has run. Software that needs one outcome waits for the
responses of its requests before it writes the command.

Use with Akebia-EC
------------------

Akebia-EC's ``stat_axis`` connects straight to ``stat_axis`` here, and its
statistics must be on (``CTRL.STAT_EN``) for every stream that the block
controls. The encoder's stream tag of a slice is the stream number of its
request, so a pipeline runs at most 256 streams, and a tag that no request
uses gives stray records.

The slice descriptor carries the slice QP of the response (its
``slice_qp_delta`` is ``qp`` less the picture parameter set's initial QP).
Each macroblock QP goes to the quantizer, and the macroblock record's
``mb_qp_delta`` then follows the Recommendation. It is coded only for a
macroblock with a nonzero coded block pattern or of type I_16x16, and it
wraps, so any QP in range can follow any other. A skipped macroblock or one
without residual keeps the QP of the macroblock before it. Its QP at the
decoder can therefore differ from the one issued, while the block's QP sums
and ``mean_qp`` count the issued QP.

``extra_bits`` of a request is 8 times the bytes of the NAL units that the
host sends with the picture outside its slices (parameter sets, SEI, access
unit delimiter), start codes included. The block charges a picture
``8 * bytes + extra_bits``, where ``bytes`` is the sum of the byte counts of
its slice records, so the CPB it reports is the buffer of the stream that
leaves the encoder.

The encoder's errors reach the block as follows.

- A slice whose descriptor the encoder rejects sends no packet, and its slice
  record, with ``rejected`` set and zero bytes and macroblocks, comes in
  output order where its packet would have been. The block retires the slice
  as an aborted one, so its picture completes flagged ``aborted`` and is
  charged its extra bits. A slice whose records were lost altogether (the
  encoder's statistics disabled, or the encoder reset alone) is still retired
  as lost by the matching rule above, when a record of a later slice arrives
  that does not fit it.
- A slice that the encoder aborts sends the records of the macroblocks
  before the error and a slice record with ``aborted`` set. Its picture
  completes flagged ``aborted`` and is charged its bytes, which include the
  aborted packet.
- A reset of the encoder alone loses the records of every slice in it.
  Software resets the block with it, or issues ABANDON for the streams
  concerned (or FLUSH_ALL) once the requests sent before the reset have
  their responses.

The quantizer and mode decision between ``mbqp_axis`` and the encoder may
hold any number of macroblocks, as long as they pass a slice on without
waiting for the QP of a later slice (the integration rule above).

Reset
-----

The block has one clock and one reset. ``rst_ni`` asserts at once, and the
reset synchronizer releases the block two rising edges of ``clk_i`` after
``rst_ni`` rises, and ``pready_o`` rises one edge later, so an access whose
access phase is the first cycle after the release takes one wait state. While the synchronized reset is asserted, every ``tready``
and ``tvalid`` output, ``pready_o`` and ``irq_o`` are low, so no port accepts
a transfer. Reset clears every control flop and every register to its reset
value, empties every queue and forgets every stream: the stream tables keep
their contents but are not read until a COMMIT writes them again. A statistics record or activity beat of a slice
dispatched before the reset is stray or belongs to the next slice after it,
so the source must be reset with the block.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - Clock
     - 480 MHz in ASAP7 at the slow corner
   * - Macroblock QPs inside a basic unit
     - one per cycle
   * - Basic-unit decision
     - at most 16 cycles
   * - Slice QP after its request beat, engine idle
     - at most 128 cycles
   * - Back-to-back slices of 64 macroblocks or more, when the later one does
       not wait for the two-picture rule
     - no gap between their QP beats
   * - Statistics records, pictures of 64 macroblocks or more
     - one per cycle, no stall
   * - CBR streams of 300 pictures or more
     - long-run rate within 3%, every one-second window within 15%, no CPB
       underflow, no overflow once the reported stuffing is added
   * - Capped VBR
     - long-run rate within 5% of the average, no underflow at the peak rate
   * - Constant QP
     - exact QPs
