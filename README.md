# Akebia-EC

Akebia-EC is an H.264/AVC entropy encoder IP in SystemVerilog. It takes
macroblock syntax records on a 256-bit AXI4-Stream and produces an Annex B
byte stream on a 64-bit AXI4-Stream, one packet per NAL unit, with CAVLC or
CABAC coding, a per-macroblock bit-count sideband for rate control and an APB4
register block. Mode decision, transform and quantization are upstream.
This is release 1.1.1 (`VERSION` register 0x00010101). Release 1.1 added a
slice record for every rejected slice descriptor to the statistics sideband,
and 1.1.1 widens that record's byte count to 32 bits, so that it holds every
slice of the subset.

```
 s_axis (256) --> ingress --> MB store (2 slots) --+--> header writer ---------------------+
                    |  ^                            |                                       v
                    v  |                            +--> router --> CAVLC coder -------> assembler --> m_axis (64)
               neighbor store                       |        \--> CABAC binarizer          |  \--> stat_axis (64)
                                                    |             --> context memory       |
                                                    |             --> arithmetic coder ----+
 APB4 <--> registers (control, status, errors, counters)
```

## Supported subset

The block codes a stated subset of the ITU-T H.264 Recommendation:
progressive frames of the Constrained Baseline, Baseline, Main, Extended
(without SP/SI slices and data partitioning), High, High 10 and High 4:2:2
profiles, 8- to 10-bit samples, 4:0:0, 4:2:0 and 4:2:2 chroma, pictures up to
`MAX_WIDTH_MBS` macroblocks wide (default 512, so 8,192 pixels). Field
pictures, MBAFF, FMO, ASO beyond what the records carry, redundant pictures,
SP/SI slices and 4:4:4 are out. Every slice starts clean, so slices of many
streams can be interleaved.

## Features

- Parameter sets and slice headers from field lists and descriptors; the
  block keeps no state between slices.
- CAVLC macroblock layer and residual coding, two levels and two run_before
  codes per cycle, all escapes.
- CABAC for every macroblock-layer element of these profiles, two bins per
  cycle through the binarizer, the context memory (initialized from the
  (m, n) tables per slice, with exact forwarding) and the arithmetic coder,
  I_PCM inside CABAC slices and `cabac_zero_word` padding judged per slice.
- Record validation with slice abort and resynchronization at the next slice.
- Emulation prevention on eight bytes per cycle; start codes; `tkeep` and
  `tuser` (stream tag, start of packet, abort).
- Statistics sideband: coded bits of every macroblock, bytes of every slice
  in 32 bits,
  and a record flagged rejected for every descriptor the block rejects, so
  that a rate controller can pair one record with every slice it planned.
- Build options `CABAC_EN`, `TRANSFORM_8X8_EN`, `HIGH422_EN`; ports, record
  formats and registers are the same in every build.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, record formats, output, errors, statistics, registers, reset |
| `doc/design.rst` | Units, internal streams, abort protocol, timing plan |
| `doc/design_review.rst` | Review findings, later faults, their fixes and the tests that cover them |
| `doc/verification.rst` | Testbench, test list, unit testbenches, proofs, cover points, regression |
| `syn/README.rst` | Synthesis, layout, equivalence and gate-level results |
| `sw/akb_ec_regs.h` | Register header for software |
| `tools/README.rst` | Which tool runs each step, and their versions |

## Running the checks

The test command is

    make ci

which runs `lint` (Verilator and slang on the full build and each reduced
build), `elab` (the synthesis tool's structural check: no latch, loop,
undriven or multiply driven net), `test` (unit testbenches, top-level tests
against the C reference model, ffmpeg decoding of every stream and picture
comparison), `formal` (SymbiYosys proofs), `coverage` (Verilator line, branch
and cover-point coverage of the top-level and unit tests) and `mutants` (30
deliberate one-line faults, each run against its test). `.ci/run` installs the
packages these use. Tests listed in `dv/known_failures.txt` are reported but do
not fail the run.

Four targets run outside CI. `make synth` synthesizes and times both blocks
at full size at the slow corner, each with its own constraints, and fails if
either misses (`make synth-rc` runs Akebia-RC alone). `make pnr` synthesizes
each unit and takes it through the stock OpenROAD flow scripts to a routed
layout at both corners, then proves the routed netlist equal to its RTL.
`make gate` runs the synthesized netlists of both blocks under their
top-level testbenches and checks from an unknown start that every control
output is known in and after reset. `make regress` runs every top-level test
on seeds 1 to 10. The simulator, synthesis, the router and the equivalence
checker are named only in `tools/`.

`make pnr` lays out each block whole, so that every path between its units and
through its top level is placed, routed and timed. Both blocks are past 40,000
cells. Akebia-EC is laid out whole at full size (`akb_ec_top`, about 156,000
cells), and Akebia-RC whole at a reduced size of 129 streams (`akb_rc_top`,
about 76,000 cells), the least at which every stream table is still the RAM
macro that it is at 256 streams. It also lays out every unit alone from the
same `syn/pnr/config.mk` and `syn/pnr/constraints.sdc` and proves each routed
netlist equal to its RTL: `akb_ingress` (with the neighbor RAMs),
`akb_mb_store` (with the store RAMs), `akb_hdr_writer`, `akb_cavlc`,
`akb_cabac_bin`, `akb_cabac_ctx`, `akb_cabac_bae`, `akb_assembler`, `akb_regs`
and `akb_fifo` at its widest and deepest instance (95 bits, 32 entries), each
at the parameters of the full-size top, and Akebia-RC's `akb_rc_ctx`,
`akb_rc_req` (with its in-flight queue), `akb_rc_fb`, `akb_rc_aq`,
`akb_rc_regs`, `akb_rc_bu` and its 32-entry queue of issue sums at the default
`akb_rc` parameters. A unit's port delays only constrain its own paths (their
minimum delays add up across a boundary, their maximum delays do not), so the
paths between units are judged by the whole-block runs. `PNR_UNITS` picks a
subset. `make pnr` fails if any entry has an unrouted net, a router DRC
violation, negative setup or hold slack at either corner, a port without both
a minimum and a maximum delay, a clock period longer than 2,083.3 ps (480
MHz), or a routed netlist that is not proved equal to its RTL. No ECO or
metal-change script or patch is kept, because every layout is built from the
RTL by `make pnr`.

## Measured results

Figures from `make test` (seed 1) unless another target is named. The
synthesis figures of both blocks come from one run of plain `make synth` on
a fresh clone of this revision, and the layout figures from one run of plain
`make pnr` on the same RTL, constraints and layout settings. Both passed
(`syn/README.rst`). The gate-level figures of Akebia-EC come from
`make gate` on the release 1.1.1 RTL, which is the encoder's current RTL.
The ranges over seeds 1 to 10 come from an earlier run of `make regress`,
before the 32-bit byte count of the slice record, and were not taken again.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| CAVLC worst-case 4:2:0 macroblock, escapes at `level_prefix` 15 | 240 cycles | 224.1 cycles (224.1 on each of seeds 1 to 10) | `tb/target_worst_main` |
| CAVLC worst-case 4:2:0 macroblock, High-profile escapes near the 16-bit limit | 240 cycles | 267.5 cycles (missed, see below) | `tb/target_worst_high` |
| Header-only macroblock (B_Direct_16x16, cbp 0) in CAVLC slices, in runs after the queues fill | 2 cycles in CAVLC | 1.88 cycles, no spacing above 2 | `tb/target_header_mb` |
| Skipped macroblock, in runs after the queues fill | 2 cycles | 1.00 cycle in CAVLC slices with `CTRL.STAT_EN` clear (CABAC slices and the statistics sideband are not measured) | `tb/target_skip_run` |
| CABAC bins per cycle over the six random CABAC mixes | at least 1.8 | 1.982 to 1.987 | `tb/target_cabac_mix_*` |
| CABAC bins per cycle over the random regression streams, seeds 1 to 10 | at least 1.8 | 1.985 (60 target runs) | `make regress` |
| First bin of a CABAC slice after its descriptor, coder idle | 80 cycles | 47 cycles (worst slice), 65 over seeds 1 to 10 | `tb/target_first_bin` |
| Line and branch coverage of the RTL | 90% | 99.3% of lines, 98.5% of branches | `make coverage` |
| Cover points of the test plan | all | all 191 (`c_forward_stalled` from the context memory's own testbench) | `make coverage` |
| Mutants caught | 30, at most two waived | 26 killed, M15 and M26 proved equivalent, M07 waived, M28 survives (see below) | `make mutants` |
| Synthesis at 480 MHz, ASAP7 slow corner | no negative slack | +79.0 ps by the layout estimate; +46.1 ps by ideal clock; 156,462 cells, 31,076 um2 | `make synth` |
| Layout of the whole block at full size, 480 MHz, slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack | met: worst setup +138.3 ps (WC), worst hold +12.8 ps (BC); worst path between instances +140.4 ps (setup, WC) and +14.0 ps (hold, BC); 155,946 cells synthesized, 213,842 routed; 0 DRC, 0 unrouted, every port with a minimum and a maximum delay | `make pnr` |
| Routed netlist of the whole block equal to its RTL | proved | proved from any power-up state, with the checker's rule on clock and reset glitches off (`tools/README.rst`) | `make pnr` |
| Layout of each unit at 480 MHz, slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack | 10 of 10 units met; worst setup +106.1 ps (`akb_cabac_bin`, WC), worst hold +11.0 ps (`akb_ingress`, BC); 0 DRC, 0 unrouted | `make pnr` |
| Routed netlist of each unit equal to its RTL | proved | 10 of 10 proved | `make pnr` |
| Synthesized netlist under the top-level testbench, and from unknown state through reset | pass, every control output known | `mix_420_8bit` and `cabac_mix_420_8bit` match the model on the release 1.1.1 netlist; every control output known (139 checks) | `make gate` |
| Arithmetic coder's output bits equal to a one-bin coder's | proved | unbounded (1-induction) | `make formal` |

## Known issues

- `tb/target_worst_high` misses the 240-cycle target: with High-profile
  escapes near the 16-bit level limit a worst-case 4:2:0 macroblock leaves
  about 2,140 bytes after emulation prevention, which takes 267 cycles of the
  64-bit output port (267.1 to 267.5 over seeds 1 to 10). The miss is caused
  by the port width.
- `tb/cabac_outstanding` does not reach its run of 2,000 outstanding bits.
  The generator chooses every bin of the I macroblocks on the model's coder
  state, but the longest runs it builds are 1,294 bits with seed 1 (761 to
  1,305 over seeds 1 to 10), because a run ends where the value that keeps it
  falls on a subinterval boundary. Every packet of the run matches the model
  and ffmpeg decodes the streams. Runs of 6,000 bits are tested in the
  arithmetic coder's own testbench, and the coder's output is proved equal to
  a one-bin coder's for runs of any length.
- Mutant M28 (the coder's error word popped a cycle late) survives and is not
  equivalent. It changes no byte, record or register, only the cycle in which
  `s_axis_tready_o` takes later beats when the coder's queue is full, and the
  specification sets no cycle bound that a test could check. M07 and M26 were
  the two waivers before; M26 is now proved equivalent on the outputs, so M07
  is the only waiver (`dv/mutants/waivers.txt`).
- The realignment half of the emulation-prevention proof (`formal/ep`, task
  `align`) is bounded at depth 9, because a 1-induction fails without
  invariants on the realignment buffer.
- The unit layouts time each unit's own paths only. Their maximum port
  delays do not add up across a boundary, so a path between units is judged
  by the whole-block layouts (`akb_ec_top`, `akb_rc_top`), not by the unit
  runs. The proofs of both whole blocks run with the checker's rule on
  clock and reset glitches off, because the reset synchronizer's output flop
  has no partner of its own in the RTL, so glitches that the layout might add
  on clocks and resets are not looked for. The 50 ps clock uncertainty also
  applies to hold, so hold repair adds many buffers (`akb_cabac_bin` grows
  from about 32,000 to 49,000 cells). The routed netlists are not simulated,
  and KLayout DRC, LVS, antenna, IR drop and power checks are not run.
- The header-only and skip targets are measured after the first 64
  macroblocks of each run, when the queues behind the ingress are full. The
  earlier macroblocks of a run include work left from the slice before.
- Only seed 1 of each test runs in CI. `make regress` was run once, on sources
  that changed during the run; the failures it found were fixed and those
  tests passed again on their failing seeds, but the whole regression was not
  repeated. The seed figures of the five target tests come from runs of those
  tests alone on seeds 1 to 10, after the regression.

## Akebia-RC

Akebia-RC is the rate-control and macroblock QP-modulation engine that sits
beside Akebia-EC in each encoder pipeline. It keeps the rate state of up to
`NUM_STREAMS` (default 256) interleaved streams, plans the base QP of every
picture from a bit budget and a model of the coded picture buffer (CPB),
corrects the QP inside the picture from the bits that come back, and gives
every macroblock its QP from its activity and a region-of-interest offset. Its
only tie to the encoder is the statistics record format of the encoder's
`stat_axis`, which it takes as its feedback input. Its `VERSION` register
reads 0x00010001 (release 1.0.1, which takes the encoder's 32-bit slice byte
count, counts records at the `stat_axis` handshake and takes the next slice
as the last basic unit of the slice before leaves). This revision also
decides a basic unit in the cycle the unit before it leaves, from snapshot
results worked out ahead, so that slices follow short last units without a
gap, and reads its per-stream flops as zero for a stream number past the
last stream when `NUM_STREAMS` is not a power of two. `VERSION` does not show
these changes. Top `akb_rc`, file list `rtl/akb_rc.f`.

```
 req_axis --> request unit --plan--> context engine (config, model) --> rpt_axis
  sqp_axis <--|     |  in-flight queue      ^  completion jobs
                    v        |              |   ^ snapshot of the picture in flight
 act_axis --> basic-unit control --> AQ --> mbqp_axis
                  ^ snapshots    |  issue sums
 stat_axis -----> feedback unit <-+
 APB4 <--> registers (stream window, commands, errors, counters)
```

### Features

- Constant QP, CBR with the stuffing it needs, and capped VBR per stream;
  I, P and B pictures with IDR; luma bit depths 8 to 10.
- Picture plans in the log2 domain in fixed point: target from the rate and
  the CPB, macroblock share of the target, change limit, CPB bounds and QP
  range in that order; one model per picture type, with I and B following
  the P model, and the request's picture activity moving the model.
- The CPB seen as it is: a plan counts its stream's picture still in flight
  at a projection from the records already returned, not at its target.
- Basic-unit correction from atomic snapshots of the returned bits, with a
  CPB guard that solves for the QP keeping the picture under its upper bound,
  at every basic unit and at least every 32 macroblocks (a row) with basic
  units off; per-macroblock QP from activity and ROI.
- Delayed and lost feedback: every decision reports the record position and
  configuration generation it used, so a reference model replays it; lost,
  aborted, rejected and stray records are retired by a fixed rule, and
  ABANDON and FLUSH_ALL retire what is left.
- APB4 registers with an indirect per-stream configuration window, commands,
  sticky errors with the first error, an interrupt and counters
  (`sw/akb_rc_regs.h`).

### Documents

| Document | Contents |
| --- | --- |
| `doc/rc_interface.rst` | Ports, records, registers, the rate model in fixed point, errors, reset, targets |
| `doc/rc_design.rst` | Units, queues, stream tables and their arbiters, ordering rules, timing plan |
| `doc/design_review.rst` | Review findings of the plan, of the CPB protection change and the faults found later (section Akebia-RC) |
| `dv/rc/README.rst` | Testbench, reference model, test plan and cover points, and how the rate figures are measured |
| `dv/sys/README.rst` | System testbench of Akebia-RC driving Akebia-EC |

### Checks

`make ci` runs Akebia-RC's checks with the encoder's: `lint` (Verilator and
slang at the default size, `rc_full`, and with one stream, `rc_one`), `elab`,
`test` (the top-level tests `rc/NAME`, every output beat compared with the
bit-exact C reference model, and the model's self-test), `formal` (the
in-flight queue and the feedback unit's accounting), `coverage` (line and
branch coverage of `rtl/rc` and the test plan's cover points over the same
tests under Verilator, `coverage/rc`) and `mutants` (the block's 30 rows of
the table). Outside CI, `make synth` synthesizes the block at full size
after the encoder, `make pnr` lays it out whole at 129 streams and unit by
unit, `make gate` also runs its netlist, and `make rc-rate` runs the model
alone for 600 pictures a stream.

### System test with Akebia-EC

The system testbench (`dv/sys`) closes the loop through the encoder. A C
scenario plays the slice scheduler, the pre-analysis and a quantizer
pipeline of a few macroblocks. A content model gives every macroblock
transform coefficients, which are quantized with the macroblock's QP from
`mbqp_axis`, so the bits fall as the QP rises. The records, with
`mb_qp_delta` derived by the Recommendation's rules, go to Akebia-EC, whose
`stat_axis` feeds the engine directly. Every packet and statistics record is
compared with the encoder's model, every output beat of the engine with its
model, ffmpeg decodes every stream, and the CPB is computed from the actual
NAL bytes of each picture. `make test` runs four system tests on seed 1
(`sys/rate_cavlc`, `sys/rate_cabac`, `sys/errors`, `sys/mix`), their decoder
checks (`ffmpeg/sys_NAME`), the rate figures of the two rate tests
(`sys-rate/NAME`) and the content model's self-test. `make sys-long` runs the
rate tests on seeds 1 to 3.

### Measured results

Figures from `make test` (seed 1) unless another target is named, all from
the RTL of this revision (`make sys-long` was run again on it, and
`make rc-rate` runs the model alone). The rate figures come from the scenario cases `rc_cbr_rate`, `rc_vbr_rate`,
`rc_cqp_exact` and `rc_cut_activity` (four streams of 330 pictures of 8 to 32
macroblocks each, GOPs of 15 to 30, a scene cut in one picture of fifty, and
in `rc_cut_activity` one in thirty of three times the content, which the
macroblock and picture activity follow), from `make rc-rate`, which runs the
reference model alone on `rc_rate` (eight streams of 600 pictures), and from
the system tests through Akebia-EC (`sys_rate_cavlc` and `sys_rate_cabac`: a
CBR, a VBR and a constant-QP stream of 330 pictures of 4x3 to 6x4
macroblocks each, calibrated to run at QP 16 to 34, GOPs of 15 to 30, a scene
cut every four seconds on average, one P or B slice in twenty with every
macroblock skipped). A scenario's pictures and content depend only on its
case and seed, not on the timing of the traffic, so the simulator and
Verilator see the same streams.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Macroblock QPs inside a basic unit | one per cycle | no gap | `rc/target_flow`, `rc/target_latency` |
| Basic-unit decision, CPB guard included | at most 16 cycles | 4 cycles at most in `rc/target_latency`, 9 in `rc/guard_latency`; a later slice's first decision at most 13 idle cycles in `rc/guard_latency` and 12 in `rc/head_decision` and `rc/head_decision_evicted` | `rc/target_latency`, `rc/guard_latency`, `rc/head_decision`, `rc/head_decision_evicted` |
| Slice QP after its request beat, engine idle | at most 128 cycles | 48 cycles | `rc/target_latency` |
| Back-to-back slices of 64 macroblocks or more, not held by the two-picture rule | no gap | no gap in `rc/target_flow`; no gap for first and later slices after last basic units of one and two macroblocks, in CQP in units of 1, 2, 8, 16 and 32 and in CBR and VBR in units of 1 to 8, 16 and 32, after a slice of the same stream and of another (`rc/target_unit_end`), and in the directed cases of units of 16 and 8 (`rc/later_slice_gap`, `rc/slice_end`), of 4 in CBR and of 1 and 2 in CQP (`rc/short_unit_gap`, `rc/short_unit_gap_cqp1`, `rc/short_unit_gap_cqp2`) | `rc/target_flow`, `rc/target_unit_end`, `rc/slice_end`, `rc/later_slice_gap`, `rc/short_unit_gap*` |
| Statistics records, pictures of 64 macroblocks or more | no stall | no stall | `rc/target_flow` |
| COMMIT, INIT and READ | at most 16 cycles | 6 cycles at most | every `rc/` test |
| CBR long-run rate | within 3% | 0.2% to 0.8% (`rc/cbr_rate`), 0.15% to 1.24% (`rc/cut_activity`) | `rc/cbr_rate`, `rc/cut_activity` |
| CBR one-second windows | within 15% | 9.0% to 20.4% in `rc/cbr_rate` (three of four streams missed), 9.7% to 19.2% in `rc/cut_activity` (two of four missed); in `make rc-rate`, 11 of 13 CBR streams missed on seeds 1 to 3, up to 45.8% | `rc/cbr_rate`, `rc/cut_activity`, `make rc-rate` |
| CBR underflow, and overflow once stuffing is added | none | none in `rc/cbr_rate`, `rc/cut_activity` and `rc/guard_cut`; in `make rc-rate`, two underflows on one stream of seed 1 (missed), none on seeds 2 and 3 | `rc/cbr_rate`, `rc/cut_activity`, `rc/guard_cut`, `make rc-rate` |
| CPB guard on an unforeseen cut of three times the content, 1920x1080 I picture, basic units off, CPB at 30% | no underflow | no underflow, the guard decided 600 QP beats | `rc/guard_cut` |
| VBR long-run rate | within 5% | 0.8% to 2.2% (Verilator 0.8% to 2.1%); at most 2.7% in `make rc-rate` on seeds 1 to 3 | `rc/vbr_rate`, `make rc-rate` |
| VBR underflow at the peak rate | none | none | `rc/vbr_rate`, `make rc-rate` |
| Constant QP | exact QPs | exact on every stream | `rc/cqp_exact` |
| Through Akebia-EC: CBR long-run rate | within 3% | 0.55% (CAVLC), 0.66% (CABAC); 0.02% to 0.72% on seeds 1 to 3 | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: CBR one-second windows | within 15% | 12.6% (CAVLC), 12.0% (CABAC); 6.9% to 12.6% on seeds 1 to 3 | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: CBR underflow, and overflow once stuffing is added, from the NAL bytes | none | none, and every reported CPB and stuffing equal to the one from the NAL bytes | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: VBR long-run rate, and underflow at the peak rate | within 5%, none | 2.13% (CAVLC), 2.02% (CABAC); 0.22% to 4.63% on seeds 1 to 3; no underflow | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: constant QP | exact QPs | exact | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac` |
| Through Akebia-EC: packets and statistics equal to the encoder's model, decisions equal to the engine's model, streams decoded by ffmpeg | every one | every one in the four system tests; in `sys/errors` a rejected descriptor of a picture's only slice is followed at once by the stream's next picture, which is reported exact | `sys/NAME`, `ffmpeg/sys_NAME` |
| Synthesis at full size (256 streams), 480 MHz, ASAP7 slow corner | no negative slack | +133.0 ps by the layout estimate; +23.4 ps by ideal clock; 84,075 cells, 32,550 um2 | `make synth` |
| Layout of the whole block at 129 streams (every table a macro as at full size), 480 MHz, slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack | met: worst setup +105.7 ps (WC), worst hold +14.1 ps (BC); worst path between instances +182.1 ps (setup, WC) and +14.1 ps (hold, BC); 76,187 cells synthesized, 115,871 routed; 0 DRC, 0 unrouted, every port with a minimum and a maximum delay | `make pnr` |
| Routed netlist of the whole block equal to its RTL | proved | proved from any power-up state, with the checker's rule on clock and reset glitches off (`tools/README.rst`) | `make pnr` |
| Layout of each unit at 480 MHz, slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack | 7 of 7 met (six units and the issue-sums queue); worst setup +24.9 ps (`akb_rc_bu`, WC), worst hold +12.2 ps (`akb_rc_ctx`, BC); 0 DRC, 0 unrouted | `make pnr` |
| Routed netlist of each unit equal to its RTL | proved | 7 of 7 proved | `make pnr` |
| Synthesized netlist under the top-level testbench, and from unknown state through reset | pass, every control output known | `rc/mix` and `rc/reset_mid` match the model, with the same summary as in RTL; every control output known in and after reset (146 checks); on the netlist of this revision | `make gate` |
| In-flight queue: order, count, marks | proved | unbounded at depths 2, 4 and 8 | `make formal` |
| Feedback accounting: every record counted once, job order, done counts, a rejected record closing its picture as aborted | proved | unbounded with 2 and 4 slices in flight | `make formal` |
| Line and branch coverage of `rtl/rc` | 90% | 97.1% of lines, 96.3% of branches | `make coverage` |
| Cover points of the test plan | all | all 94: the 51 cover properties of the test plan and the 43 bins of its three cover groups (`dv/rc/README.rst`) | `make coverage` |
| Mutants | 30, at most two waived | 34 rows: 30 killed, M34 and M52 proved equivalent, M36 and M61 waived | `make mutants` |

### Known issues

- A later slice whose picture has no snapshot result when it is taken waits
  for a snapshot, its logs and the four decision steps, and for the guard QP
  when the guard acts. The tests measured at most 13 idle cycles before such
  a slice's first QP beat (`rc/guard_latency`). By the design's timing, not
  measured, the worst alignment (a refresh's snapshot taken in the cycle
  before the slice reaches the head, a one-macroblock slice before it, and
  the guard acting) reaches the 16 cycles of the target with no margin.
- Until a picture's first threshold search has ended (22 cycles after its
  first result, 25 with a clip range of 64 QPs), its units are decided by
  the four steps, so units under six macroblocks in CBR and VBR then leave
  gaps between their QP beats inside the slice, within the decision target.
- An error slice after a short last unit is not measured by a test. The
  snapshot side's wait for a later slice's progress word after its snapshot
  answer is never reached, because the answer always comes later, so its
  lines count as missed in `coverage/rc`.
- One-second windows of CBR streams miss the 15% target in the engine's own
  rate cases: three of four streams of `rc/cbr_rate` (20.4%, 16.7%, 15.7%),
  two of four of `rc/cut_activity` (16.6%, 19.2%), and most CBR streams of
  `make rc-rate` (up to 31.4%, 23.4% and 45.8% on seeds 1 to 3), while every
  long-run rate holds within 1.2%. The worst windows follow scene cuts of 1.5
  to 3 times the content in pictures of 8 to 32 macroblocks: the first
  pictures after a cut come in 50% to 130% over while the QP climbs by the
  change limit, and the plans then aim 15% to 20% under the rate to refill
  the CPB, which brings windows under the target in turn. Most of these
  pictures are smaller than one guard interval, so the guard cannot act
  inside them. The projection of the picture
  in flight and the CPB guard, with the refinements of their review (rows RC1
  to RC7 of the review table), removed every underflow of `rc/cbr_rate` and
  `rc/cut_activity`. The scenario was then made independent of the traffic's
  timing and its activity made to follow the cuts of `rc/cut_activity`, and
  the figures were taken again: the window miss stands, and these are its
  best figures. Through Akebia-EC every CBR window holds within 12.6% on
  seeds 1 to 3.
- Two rate figures are worse than at the last release, because decisions
  now take their snapshots at other times: the worst CBR window of
  `rc/cbr_rate` (s0, 20.4% against 20.2%) and the worst CBR long-run rate
  through Akebia-EC on seeds 1 to 3 (0.72% against 0.59%, inside the 3%
  target). Others improved (`rc/cbr_rate` s2, 15.7% against 16.9%, and VBR
  through Akebia-EC, at most 4.63% against 4.99%).
- `make rc-rate` seed 1 underflows twice on stream s7, on I pictures 18 and
  35 of 180 macroblocks after scene cuts (87,102 and 63,130 bits against
  targets of 31,041 and 28,464). That case returns a slice's records only
  after its last QP, so every guard start of these pictures was decided with
  none of their records back, and the next plan saw none of picture 18's
  records and all of picture 35's only after the CPB had underflowed.
- The ideal-clock slack of Akebia-RC in `make synth` moves by tens of
  picoseconds between builds of nearly the same RTL (+42.2 ps before the
  stream-range guards, which are constant at 256 streams, and +23.4 ps with
  them), so it is no bound for a later change of any unit.
- The whole block is laid out at 129 streams, not at its full 256. Its
  routed netlist is proved without the checker's control rule, as the whole
  Akebia-EC's is, so glitches that the layout might add on clocks and resets
  are not looked for. The routed netlists are not simulated, and the flow's
  sign-off DRC, LVS, antenna, IR drop and power checks are not judged.
- At a stream count that is not a power of two, the request unit still
  builds the in-flight entry of a closing picture from a read past the last
  stream after FLUSH_ALL or the abandon of the last stream. That X stays on
  the entry's wires, because the entry is only pushed for an open stream,
  and the whole-block proof at 129 streams passes with it.
- A picture in flight when its stream changes from CQP to CBR counts at
  about its extra bits in the next plan, and a picture with no record back
  counts up to 2.4% under its share through the LOG2 and EXP2 tables (rows
  RC8 and RC9 of the review table). An aborted slice's bits leave the
  projection of its picture although its bytes are charged (row RC4).
- Under Verilator, which starts every flop at zero, the block's assertions
  are switched off until the testbench's first reset, because the
  synchronized reset has no falling edge before it.
- The system testbench runs only at the blocks' default parameters and has
  no Verilator build, so it adds nothing to the coverage figures.
- Mutant M61 (the plan's flag for a positive CPB lower bound) is waived,
  not proved: it differs only when that bound is exactly one bit, which no
  test reaches, and a proof needs a miter of the plan's bound steps.
- Only seed 1 of each test runs in CI.
