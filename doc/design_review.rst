Design review
=============

The architecture was reviewed before any design work by reviewers who had no
part in it and saw only the requirements and the plan. They worked concrete
cases through it and reported only faults they could show. A second reading of
the plan, also before the RTL was run, added the cases marked R. Each row gives
the failing case, its severity, the fix now in the design (or why there is
none) and the test or run that covers it. Tests named here are top-level tests
of ``make test`` (see the test plan in ``verification.rst``) unless the row
says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - CABAC I slice: the ``mb_type`` context of macroblock 1 depends on
       whether its neighbors are I_NxN, but the stored class only said
       intra, so I_16x16 and I_NxN neighbors gave the same context.
     - high
     - The neighbor class separates I_NxN from other intra types
       (``mb_class_e``).
     - ``cabac_mix`` and the per-format CABAC mixes (I slices with both
       intra classes as neighbors, decoded by ffmpeg)
   * - O2
     - CABAC P slice with QP modulation: the first ``mb_qp_delta`` bin's
       context depends on the previous macroblock in decoding order, which
       no neighbor field carries.
     - high
     - The binarizer keeps a previous-macroblock flag of its own.
     - CABAC mixes with random ``mb_qp_delta``, decoded by ffmpeg
   * - O3
     - Picture one macroblock wide: the top neighbor of macroblock 1 is
       macroblock 0's bottom edge, but the plan took it from the left flops,
       which hold the right edge (CAVLC nC 16 instead of 0).
     - medium
     - The bottom edge of column 0 is kept in a flop word and serves every
       top read of column 0 (see R2).
     - ``width_1``
   * - O4
     - CABAC ``coded_block_flag`` beside an 8x8-transform macroblock: per-4x4
       flags taken from interleaved TotalCoeff are 0 where the 8x8 block's flag
       is inferred 1.
     - medium
     - In the edge state every 4x4 flag of an 8x8-transform quadrant is the
       quadrant's coded block pattern bit; TotalCoeff per part is kept for nC.
     - ``cabac_t8x8_mix`` (8x8-transform macroblocks beside 4x4 ones, left
       and top)
   * - O5
     - Two CAVLC slices back to back: the first slice's end marker was left at
       the head of the residual stream, so the second slice's first splice
       ended at once.
     - medium
     - Every coder stream carries exactly one terminal marker per slice,
       consumed by that slice's NAL end; an assertion in the assembler checks
       it.
     - every multi-slice stream test, e.g. ``mix_420_8bit``, ``streams_4``
   * - E1
     - CAVLC coder abort at macroblock 5 of 10: the assembler dropped coder
       output to the slice end, but the header writer's queued commands then
       paired with the next slice's residual.
     - high
     - On a coder abort the assembler discards commands up to the slice's NAL
       end and coder output up to its end marker, together (see R1).
     - ``error_level_prefix``, ``error_all``
   * - E2
     - CABAC: a new slice's context initialization could overwrite the
       contexts of a slice still in flight.
     - high
     - Initialization starts from the slice-start marker in the bin stream.
     - CABAC streams of many slices (``cabac_mix``, ``cabac_width_1``); the
       context checker of the testbench compares every state; the context
       memory's own testbench (``unit/ctx``) sends slice starts while bins of
       the slice before are still inside
   * - E3
     - CABAC: an 8x8-transform quadrant with its pattern bit set and all levels
       zero has no coding.
     - high
     - The ingress rejects it with EMPTY_8X8 in CABAC slices.
     - ``cabac_error_all`` and the generator's EMPTY_8X8 injection
   * - E4
     - A reset in the middle of an output packet leaves it without
       ``tlast``, so a sink that was not reset joins it to the next packet.
     - medium
     - ``tuser[8]`` flags the first beat of every packet.
     - ``reset_mid``; top-level assertion ``m_axis_sop_first_beat``
   * - B1
     - CAVLC worst case with High-profile escapes: 36-bit codes, about 2,120
       bytes a macroblock, beyond the 64-bit port in 240 cycles.
     - high
     - The packer takes 72 bits a cycle; both worst cases are measured against
       240 cycles.
     - ``target_worst_main``, ``target_worst_high``; the CAVLC unit testbench
   * - B2
     - Blocks with TotalCoeff 15 took levels and runs in series, 358 cycles a
       macroblock.
     - high
     - Runs are coded two a cycle beside the levels; a block costs at most
       ceil(TotalCoeff/2) + 1 cycles.
     - CAVLC unit testbench (cycles per block checked); ``target_worst_main``
   * - B3
     - CAVLC B_8x8 with four B_Bi_4x4: about 80 header fields at one a merge
       cycle plus the residual, about 252 cycles.
     - medium
     - The header writer packs fields into 64-bit words, and the command queue
       holds a header's worth of words.
     - ``mix_420_8bit`` and the other B-slice streams (throughput not measured
       separately)
   * - B4
     - One-beat macroblocks need a top read and a bottom write in one cycle on
       a single-port RAM.
     - medium
     - Two RAM banks on column parity.
     - ``target_header_mb`` (``header_runs``), ``target_skip_run``
       (``skip_runs``), ``one_beat_direct``
   * - B5
     - With terminate bins issued alone, half-skipped CABAC content averages
       under 1.8 bins a cycle.
     - medium
     - A terminate bin of value 0 pairs like a regular bin.
     - ``target_cabac_mix_*`` (bins a cycle over the CABAC regression mixes)
   * - R1
     - A coder abort (``level_prefix`` limit at macroblock 10) followed by an
       ingress error in the same slice: neither a NAL end nor an end marker
       ever comes, so the assembler discards through the next slice or hangs.
       In CABAC one ingress error is enough.
     - high
     - Every slice ends with exactly one terminal token in each stream, normal
       or aborted; coder errors use a separate, non-terminal marker; every
       discard stops at the terminal token of either kind.
     - ``error_coder_then_ingress`` (a ``level_prefix`` error and then an
       illegal ``mb_type`` in one slice, with the following slices compared
       intact), ``cabac_error_all``
   * - R2
     - Odd picture width with gapless input: at the row wrap the last column
       and column 0 are both even, so one bank gets a read and a write in one
       cycle.
     - high
     - Column 0 is never read from the RAM; its bottom edge is a flop word.
     - ``odd_width_45``
   * - R3
     - CABAC padding judged per slice against the whole picture's macroblock
       count lets a picture of several slices exceed the Recommendation's bin
       limit.
     - medium
     - The per-slice test uses the slice's own macroblock count, so the
       allowances of the slices add up to the picture's (interface
       specification, CABAC slices).
     - ``cabac_worst_main`` (slices that need ``cabac_zero_word`` padding,
       compared with the model byte for byte)
   * - R4
     - ``rst_ni`` released near a clock edge lets some flops leave reset a
       cycle before others, so a port can accept a beat while the logic
       behind it is still in reset.
     - high
     - A reset synchronizer (``akb_rst_sync``) asserts asynchronously and
       releases on the clock; every flop and every port handshake runs from
       its output.
     - ``reset_edges``, ``first_cycle``; top-level assertions
       ``no_input_in_reset`` and ``no_output_in_reset``

Later changes
-------------

Four faults were found after the RTL ran, by the regression, a test,
synthesis and a reading of the statistics sideband against the subset, and
each changed the design or its specification. They were worked through in
the same way before the fix went in.

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A run of outstanding bits that fits one 64-bit chunk without the bits
       that follow it (a 124-bit run, resolved with a 1 and a tail of four
       bits): the arithmetic coder's drain count wrapped and the coder sent
       ones without end.
     - high
     - Each part of a drained run takes at most what is left of it, and a
       tail that does not fit beside the last part goes out in a chunk of its
       own.
     - ``formal/bae`` (the packer's output bits proved equal to the one-bin
       coder's, unbounded), ``unit/bae`` (runs of 40 to 200 bits with random
       tails), ``cabac_outstanding``, ``cabac_outstanding_short``
   * - L2
     - A CAVLC ``level_prefix`` error in macroblock 10 and an illegal
       ``mb_type`` in macroblock 11: the ingress finds the second error first,
       so ``ERR_FIRST`` depends on timing that no record fixes.
     - low
     - The specification states that ``ERR_FIRST`` holds the first ingress or
       the first coder error, whichever is found first.
     - ``error_coder_then_ingress``; ``make regress`` seeds 3, 5, 8 and 10
   * - L3
     - The statistics counters of port transfers took ``m_axis_tready_i``
       through the output handshake into a 32-bit increment in one cycle,
       77 ps short of the clock.
     - medium
     - Transfer events are registered before the counters, which therefore
       lag the port by one cycle, as the specification now states with the
       outcome of a clear in that cycle.
     - ``make synth``; ``collide`` (every read and clear against the lag),
       ``regs``
   * - L4
     - An IDR slice of 26,373 I_PCM macroblocks at 4:2:2 and 10 bits, every
       sample 1023, with ``CTRL.STAT_EN`` set: the packet of 16,931,474 bytes
       was right, but the slice record gave 154,258 bytes, because the
       assembler counted packet bytes in the 24 bits of the record field.
       A rate controller charged that picture 16.8 MB too few.
     - high
     - The slice record carries a 32-bit byte count at ``[43:12]`` and the
       macroblock count at ``[61:44]``, which holds every slice of the
       subset. The assembler counts whole beats and adds the last beat's
       bytes from its ``tkeep``. Akebia-RC takes the same record.
     - ``stat_long`` (the case itself), every statistics check of the
       encoder's tests, ``rc/huge_bytes``

Akebia-RC
---------

The rate-control block's plan had its own review, by a reviewer who saw only
the requirements, the plan and the encoder's statistics sideband. Each
finding is fixed in the design. The tests named here are the Akebia-RC
top-level tests of ``make test`` (``rc/NAME``, see ``dv/rc/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC1
     - CIF preview with four slices a picture: the first slice of picture
       P+1 writes its issue sums back before the last record of P returns,
       so P's update takes its mean QP from P+1, and the basic-unit snapshots
       of P+1 count P's bits.
     - high
     - A picture's issue sums travel with its last slice in the issue sums
       queue, its feedback sums in its completion job, and the picture sums
       of the feedback unit are tagged with the picture's ``pic_seq``, so a
       snapshot counts only its own picture.
     - ``rc/live_pictures`` (multi-slice pictures of one stream with two
       pictures live), ``rc/mix``
   * - RC2
     - A slice that never reports back (a descriptor rejected by the
       encoder, statistics disabled, the encoder reset alone) blocks the one
       in-flight queue and so every stream.
     - high
     - A record that fits a later entry retires the entries before it as
       lost, a record that fits none is dropped as stray, and ABANDON and
       FLUSH_ALL retire what is left.
     - ``rc/lost_slices`` (no records, no slice record, stray records),
       ``rc/abandon_flush``
   * - RC3
     - P's last record is record n and the engine is busy; P+1's plan
       reports n+3 but counts P at its target, while a replay at n+3 sees P
       complete, so the plan cannot be replayed.
     - high
     - Completion jobs run before plans, a plan starts only when the
       completion queue is empty and the feedback unit is settled, and it
       reports the stream's completion count and configuration generation.
     - ``rc/plan_wait``, and every plan of every test, replayed by the model
       at its reported position
   * - RC4
     - CBR at QP 30 with a change limit of 3 meets a scene cut four times as
       complex: the bound needs QP 42, the limit gives 33, and the picture is
       2.8 times its bound, so the CPB underflows.
     - high
     - The QP is taken from the model, then the change limit, then the CPB
       bounds, then the QP range, which always wins and reports ``unmet``.
     - ``rc/scene_cut``, ``rc/cpb_empty``
   * - RC5
     - The model fits macroblock bits but the target was the whole picture,
       so every preview overshoots by its headers, start codes and extra
       bits.
     - medium
     - The plan solves for the macroblock share, the target less the extra
       bits and the type's smoothed non-macroblock bits.
     - ``rc/vbr_extra_bits``

Nine faults of Akebia-RC were found after its RTL ran, RL6 and RL7 in the
system test with Akebia-EC. RL4 to RL6 changed the specified algorithm, and
were worked through in the same way before the change went in.

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RL1
     - COMMIT of a new stream and then INIT before its first plan: both
       toggled the stream's fresh-state request, which cancelled out, and
       the first plan read an unwritten model word.
     - high
     - The engine's acknowledge goes to the register block, and a toggle
       still waiting for it is left alone.
     - ``rc/mix``, ``rc/init_busy``
   * - RL2
     - A later slice of stream 0 after two error slices of invalid streams:
       an error slice with ``first_slice`` set overwrote the progress that
       the basic-unit control forwards between slices of one stream.
     - high
     - An error slice leaves the forwarded progress alone.
     - ``rc/one_stream``, ``rc/errors``
   * - RL3
     - A record of an abandoned slice that is not the head retired every
       live entry before it as lost.
     - medium
     - Abandoned and synthetic entries fit no record, as the specification
       now states.
     - ``rc/abandon_flush``
   * - RL4
     - CBR stream with a basic unit of one row and records that come back a
       row late: the projection took the macroblocks issued but not yet
       returned as free, so every decision stepped the QP down and pictures
       came in at about 1.8 times their target.
     - high
     - A snapshot also returns the number of macroblock records of its
       picture, and the projection pays for every macroblock whose record
       has not come back.
     - ``rc/cbr_rate``, ``rc/vbr_rate``, and every basic-unit decision of
       every test, replayed by the model
   * - RL5
     - CBR stream with an I picture every 15 to 30 pictures, content that
       drifts and cuts: the I model was last updated a GOP earlier, so I
       pictures came in at up to 1.7 times their target and one-second
       windows missed the rate by up to 36%.
     - high
     - I and B complexities follow the P model at the offset they had to it
       at their own last update.
     - ``rc/cbr_rate``, ``rc/vbr_rate``, ``make rc-rate``
   * - RL6
     - CBR and VBR streams through Akebia-EC in which one P or B slice in
       twenty has every macroblock skipped: the skipped picture's few bits
       pulled the type model down by several octaves, the next pictures
       overshot, and a CBR stream underflowed its CPB (one-second windows off
       by up to 27.5%, VBR 10.6% over its rate, in the model-only run of the
       system cases).
     - high
     - One model update moves the complexity by one octave at most before
       the smoothing weight. The same runs then keep windows within 12.6%
       and VBR within 1.4% on seeds 1 to 3. The worst windows of the
       engine's own model-only run (``make rc-rate``, seeds 1 to 3) move by
       4.1 points at most.
     - ``sys/rate_cavlc``, ``sys/rate_cabac``
   * - RL7
     - The encoder rejects the descriptor of a picture's only slice, and the
       next slice in request order is the first slice of the stream's next
       picture: its records carry addresses inside the lost slice's range, so
       the lost slice takes them, and the next picture is retired as lost in
       its place.
     - low
     - Fixed at the source. Akebia-EC sends a slice record flagged
       ``rejected`` for every descriptor it rejects, in output order, and the
       engine retires that slice as an aborted one, so the next picture
       keeps its records.
     - ``sys/errors`` (the case itself), ``rc/rejected``, the encoder's
       rejection tests
   * - RL8
     - Stream A in CBR with ``bu_size`` 8 and an I picture of 65 macroblocks in
       one slice, so its last basic unit is one macroblock, then a first slice
       of stream B, both offered from the first cycle: B's first QP beat left
       three cycles after A's last one. The basic-unit control took a slice
       only once the last unit of the slice before had left, and the new
       slice's first unit then passed the response and the AQ stages.
     - medium
     - The next slice is taken in the cycle the last unit of the slice before
       leaves, and a first slice's first unit is sized from its plan when it
       is taken.
     - ``rc/slice_end`` (the case itself), ``rc/target_unit_end``,
       ``rc/target_flow``
   * - RL9
     - One statistics record taken on an idle block in cycle H: CNT_RECORDS
       showed it first to a read at H + 5, where CNT_REQUESTS and
       CNT_PICTURES show their events at H + 2, and a counter write up to
       three cycles after the handshake was followed by the record being
       added. The event came from the end of matching in the feedback unit.
     - low
     - CNT_RECORDS counts the ``stat_axis`` handshake, registered like every
       other port event.
     - ``rc/counter_timing``
   * - RL10
     - One CQP stream in units of 16 and two pictures of 130 macroblocks, each
       in two slices of 65, with every request and activity beat offered from
       the first cycle: the later slice's first QP beat left ten cycles after
       the one-macroblock last unit of the slice before (six in the second
       picture), and up to 14 in units of 8. Its decision could only start
       after that unit's decision, each about 15 cycles on the one decision
       datapath, so decisions kept at most one unit ahead of the beats.
     - medium
     - The snapshot side works out each picture's snapshot results ahead of
       the decisions, so a decision is only the four steps that chain from
       the previous unit's QP, and none in constant QP. A later slice of
       another stream has its progress read and its result worked out while
       it waits at the head of the slice queue. Later slices after last units
       of one and two macroblocks leave no gap in units of 8 and more.
     - ``rc/later_slice_gap`` (the case itself), ``rc/target_unit_end``
   * - RL11
     - One CBR stream in units of 4 and two pictures of 130 macroblocks, each
       in two slices of 65, with every request and activity beat offered from
       the first cycle: the later slice's first QP beat left six cycles after
       the one-macroblock last unit of the slice before, two cycles in CQP
       with units of 1 and 2. A unit's decision still started only after the
       unit before it entered the basic-unit queue, so units under six
       macroblocks (two in CQP) never built a lead. A later slice of another
       stream that reached the head of the slice queue as the slice before it
       ended started its snapshot work only after its progress read, and its
       first QP beat came 17 idle cycles after the beat before it.
     - medium
     - The snapshot side searches each result for the QPs at which the
       tolerance steps and the guard act, and a unit whose picture has such a
       full result is decided in the cycle the unit before it leaves, in
       every mode. A later slice's snapshot work starts when it reaches the
       head, a result can be used before its guard QP is ready, and a new
       result replaces the less recently used of two slots that neither the
       current nor the head slice needs.
     - ``rc/short_unit_gap``, ``rc/short_unit_gap_cqp1``,
       ``rc/short_unit_gap_cqp2``, ``rc/target_unit_end`` (units of 1 to 7
       now judged), ``rc/head_decision``, ``rc/head_decision_evicted``
   * - RL12
     - ``make synth-rc`` gave -99.1 ps by ideal clock, from the context
       engine's picture type through the selected model word into the
       completion's NM difference, and -32.3 ps from the basic-unit slot
       lookup into the guard's EXP2.
     - low
     - The completion and the plan register the selected type's NM, its
       ratio and the CPB refill a step before the wide adds that use them,
       and every cycle of the engine is unchanged. A basic-unit decision
       catches its snapshot result a step before its EXP2. The feedback unit
       adds a saturating sum in two halves and sums a retiring slice into the
       table word and the cache before it picks one, because those paths came
       near the clock in later builds.
     - ``make synth-rc``, ``rc/mix`` (the engine's summaries are unchanged)
   * - RL13
     - ``make pnr`` could not prove the routed netlist of the whole block at
       129 streams equal to its RTL. At a stream count that is not a power of
       two, the command decode, the request check, the engine's fresh-state
       compare and the AQ unit's mean flag indexed their per-stream flops
       past the last stream. That reads X in the RTL and any value in the
       netlist, so the proof would have needed invariants that keep such
       stream numbers out of those states.
     - low
     - Each of these reads is guarded by the stream's range and gives zero
       past the last stream. At 256 streams the guards are constant, so the
       block behaves as before at its default size.
     - ``make pnr`` (``akb_rc_top``)

CPB protection
~~~~~~~~~~~~~~

Two parts of the rate algorithm were redesigned together: a plan counts its
stream's picture still in flight at a projection from its returned records
instead of its target, and a CPB guard inside the picture solves for the QP
that keeps the projection under the upper bound, at every basic unit and at
guard starts when basic units are off. One reviewer who had no part in the
change read the specification and the change and worked cases through the
fixed-point formulas. The rows below are the faults shown, with the fix now
in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC1
     - An I picture of 8,160 macroblocks, three times the expected content,
       records 600 macroblocks behind, ``Umb`` 900,000: the guard projected
       the remaining macroblocks at the target's share, first fired at row
       48, stepped about one QP a row and ended at 946,759 bits, over the
       bound. The solution also rounded to nearest.
     - high
     - The guard projects at the larger of the model's predicted rate and,
       once a row of records is back, the returned records' rate, and
       rounds up (DIVC). The same picture is caught at row 6 with QP 33.
     - ``rc/guard_cut``, the model's self-test (the specification's
       example)
   * - RC2
     - ``Tmb`` 400,000 and ``Umb`` 300,000, base QP set by the upper bound:
       the projection at the target's share fired the guard at row 1 and
       ended the picture 29% under a bound it met exactly; with basic units
       the QP went up by the guard and down by the tolerance in turn.
     - high
     - The plan hands the issue side ``LP``, the model's prediction at the
       QP it gave, for the guard, and ``Tbu = min(Tmb, Umb)`` for the
       tolerance steps and for the projection of a picture in flight.
     - ``rc/cpb_empty``, ``rc/plan_overshoot``
   * - RC3
     - The worked example in the specification was off by up to two rows
       and gave QP 32 where its own rule gave 33.
     - medium
     - Redone in fixed point with the final rule.
     - the model's self-test
   * - RC4
     - A picture in flight with a lost slice: the projection dropped the
       lost slice's bits while its completion charges the target.
     - medium
     - A picture in flight with a slice retired as lost counts at its
       target. An aborted slice's bits still leave the projection although
       its bytes are charged; no fix, because an aborted slice is an
       encoder error and the completion puts the CPB right one picture
       later.
     - ``rc/lost_slices`` and ``rc/lost_run`` replay every plan against
       the model; no cover point shows that a plan met a picture in flight
       with a lost slice
   * - RC5
     - ABANDON of a picture in flight: abandoned entries retire without a
       record, so two plans at the same position could see different
       partial retirements and the model could not replay them.
     - medium
     - A plan starts only when no abandoned entry waits at the head of the
       in-flight queue, and an abandoned picture counts at its target once
       a slice of it is retired.
     - ``rc/abandon_flush`` and ``rc/cmd_early`` replay every plan against
       the model; no cover point shows a plan held by an abandoned head
   * - RC6
     - A basic unit of 4,080 macroblocks in a 120-wide picture: the guard
       ran only at the basic-unit start and the picture ended 300,000 bits
       over the bound.
     - medium
     - Guard starts every ``max(width_mbs, 32)`` macroblocks whatever the
       basic-unit size.
     - ``rc/guard_cut``
   * - RC7
     - A picture one macroblock wide: a guard start at every macroblock
       would give one QP every 16 cycles.
     - medium
     - Guard starts are at least 32 macroblocks apart.
     - ``rc/width_1``, ``rc/target_flow``
   * - RC8
     - A CQP picture in flight when its stream changes to CBR counts at
       about its extra bits, because its slot's share is ``EXP2(0)``.
     - low
     - None. A mode change takes effect at a picture boundary and the CQP
       picture's completion corrects the CPB one picture later.
     - none
   * - RC9
     - The LOG2 and EXP2 round trip puts a picture in flight with no record
       back up to 2.4% under its share.
     - low
     - None. The error is of the size of the model's other roundings and
       shrinks as records come back.
     - none
   * - RC10
     - BOUND_UNMET described only a plan's miss, and a guard's miss at a
       later slice's start showed only on the QP beats.
     - low
     - The error table names the guard. The slice response is unchanged,
       since every QP beat of the basic unit carries ``guard_unmet``.
     - ``rc/errors`` (cover point ``c_bu_guard_unmet``)

The review also found readings that a model writer and a designer could take
two ways, now settled in the specification: a decision uses its plan's mode,
a rejected record is taken exactly as if ``aborted`` were set, ``q`` is formed
without wrapping before the clip, the beats of error slices and CQP pictures
carry the guard flags clear, and a picture's width comes from its first
slice.
