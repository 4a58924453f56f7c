# Akebia-EC

Akebia-EC is an H.264/AVC entropy encoder IP in SystemVerilog. It takes
macroblock syntax records on a 256-bit AXI4-Stream and produces an Annex B
byte stream on a 64-bit AXI4-Stream, one packet per NAL unit, with CAVLC or
CABAC coding, a per-macroblock bit-count sideband for rate control and an APB4
register block. Mode decision, transform and quantization are upstream.
This is release 1.0 (`VERSION` register 0x00010000).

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
- Statistics sideband: coded bits of every macroblock and bytes of every slice.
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

Four targets run outside CI. `make synth` synthesizes the full design at the
slow corner. `make pnr` synthesizes each unit and takes it through the stock
OpenROAD flow scripts to a routed layout at both corners, then proves the
routed netlist equal to its RTL. `make gate` runs the synthesized netlists of
both blocks under their top-level testbenches and checks from an unknown
start that every control output is known in and after reset. `make regress`
runs every top-level test on seeds 1 to 10. The simulator, synthesis, the
router and the equivalence checker are named only in `tools/`.

The full design has about 157,000 cells, more than one layout takes, so
`make pnr` lays it out unit by unit from one `syn/pnr/config.mk` and one
`syn/pnr/constraints.sdc`: `akb_ingress` (with the neighbor RAMs),
`akb_mb_store` (with the store RAMs), `akb_hdr_writer`, `akb_cavlc`,
`akb_cabac_bin`, `akb_cabac_ctx`, `akb_cabac_bae`, `akb_assembler`, `akb_regs`
and `akb_fifo` at its widest and deepest instance (95 bits, 32 entries), each
at the parameters of the full-size top. No unit needed a reduced size. The
same target lays out Akebia-RC's `akb_rc_ctx`, `akb_rc_req` (with its
in-flight queue), `akb_rc_fb`, `akb_rc_aq`, `akb_rc_regs`, `akb_rc_bu` and its
32-entry queue of issue sums at the default `akb_rc` parameters, and
`PNR_UNITS` picks a subset.

## Measured results

Figures from `make test` (seed 1) unless another target is named.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| CAVLC worst-case 4:2:0 macroblock, escapes at `level_prefix` 15 | 240 cycles | 224.1 cycles (224.1 on each of seeds 1 to 10) | `tb/target_worst_main` |
| CAVLC worst-case 4:2:0 macroblock, High-profile escapes near the 16-bit limit | 240 cycles | 267.5 cycles (missed, see below) | `tb/target_worst_high` |
| Header-only macroblock (B_Direct_16x16, cbp 0), in runs after the queues fill | 2 cycles | 1.88 cycles, no spacing above 2 | `tb/target_header_mb` |
| Skipped macroblock, in runs after the queues fill | 2 cycles | 1.00 cycle | `tb/target_skip_run` |
| CABAC bins per cycle over the six random CABAC mixes | at least 1.8 | 1.982 to 1.987 | `tb/target_cabac_mix_*` |
| CABAC bins per cycle over the random regression streams, seeds 1 to 10 | at least 1.8 | 1.985 (60 target runs) | `make regress` |
| First bin of a CABAC slice after its descriptor, coder idle | 80 cycles | 47 cycles (worst slice), 65 over seeds 1 to 10 | `tb/target_first_bin` |
| Line and branch coverage of the RTL | 90% | 99.3% of lines, 98.3% of branches | `make coverage` |
| Cover points of the test plan | all | all 190 (`c_forward_stalled` from the context memory's own testbench) | `make coverage` |
| Mutants caught | 30, at most two waived | 26 killed, M15 and M26 proved equivalent, M07 waived, M28 survives (see below) | `make mutants` |
| Synthesis at 480 MHz, ASAP7 slow corner | no negative slack | +118.0 ps by the layout estimate, +78.0 ps by ideal clock; 157,638 cells, 31,065 um2 | `make synth` |
| Layout of each unit at 480 MHz, slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack | 10 of 10 units met; worst setup +113.0 ps (`akb_cabac_bin`, WC), worst hold +15.6 ps (`akb_ingress`, BC); 0 DRC, 0 unrouted | `make pnr` |
| Routed netlist of each unit equal to its RTL | proved | 10 of 10 proved | `make pnr` |
| Synthesized netlist under the top-level testbench, and from unknown state through reset | pass, every control output known | `mix_420_8bit` and `cabac_mix_420_8bit` match the model; every control output known | `make gate` |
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
- The ideal-clock slack of the full design holds because synthesis aims at
  95% of the period (`tools/synth.tcl`). Without that aim, a build of nearly
  the same RTL missed by 58 ps on the arithmetic coder's range loop while the
  layout estimate met the clock. Those slacks move by up to about 100 ps
  between builds.
- The layout is unit by unit, so the paths between units and the top level's
  own logic (result router, reset synchronizer) are not laid out, and the port
  delays stand in for them. The 50 ps clock uncertainty also applies to hold,
  so hold repair adds many buffers (`akb_cabac_bin` grows from about 32,000 to
  49,000 cells). The routed netlists are not simulated, and KLayout DRC, LVS,
  antenna, IR drop and power checks are not run.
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
`stat_axis`, which it takes as its feedback input. Top `akb_rc`, file list
`rtl/akb_rc.f`.

```
 req_axis --> request unit --plan--> context engine (config, model) --> rpt_axis
  sqp_axis <--|     |  in-flight queue      ^  completion jobs
                    v        |              |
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
  the P model.
- Basic-unit correction from atomic snapshots of the returned bits, and
  per-macroblock QP from activity and ROI.
- Delayed and lost feedback: every decision reports the record position and
  configuration generation it used, so a reference model replays it; lost,
  aborted and stray records are retired by a fixed rule, and ABANDON and
  FLUSH_ALL retire what is left.
- APB4 registers with an indirect per-stream configuration window, commands,
  sticky errors with the first error, an interrupt and counters
  (`sw/akb_rc_regs.h`).

### Documents

| Document | Contents |
| --- | --- |
| `doc/rc_interface.rst` | Ports, records, registers, the rate model in fixed point, errors, reset, targets |
| `doc/rc_design.rst` | Units, queues, stream tables and their arbiters, ordering rules, timing plan |
| `doc/design_review.rst` | Review findings of the plan and the faults found later (section Akebia-RC) |
| `dv/rc/README.rst` | Testbench, reference model, tests and how the rate figures are measured |
| `dv/sys/README.rst` | System testbench of Akebia-RC driving Akebia-EC |

### Checks

`make ci` runs Akebia-RC's checks with the encoder's: `lint` (Verilator and
slang at the default size, `rc_full`, and with one stream, `rc_one`), `elab`,
`test` (the top-level tests `rc/NAME`, every output beat compared with the
bit-exact C reference model, and the model's self-test), `formal` (the
in-flight queue and the feedback unit's accounting), `coverage` (line and
branch coverage of `rtl/rc` over the same tests under Verilator,
`coverage/rc`) and `mutants` (the Akebia-RC rows of the table). Outside CI,
`make synth-rc` synthesizes the block, `make gate` also runs its netlist, and
`make rc-rate` runs the model alone for 600 pictures a stream.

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

Figures from `make test` (seed 1) unless another target is named. The rate
figures come from the scenario cases `rc_cbr_rate`, `rc_vbr_rate` and
`rc_cqp_exact` (four streams of 330 small pictures each, GOPs of 15 to 30,
a scene cut in one picture of fifty), from `make rc-rate`, which runs the
reference model alone on `rc_rate` (eight streams of 600 pictures), and from
the system tests through Akebia-EC (`sys_rate_cavlc` and `sys_rate_cabac`: a
CBR, a VBR and a constant-QP stream of 330 pictures of 4x3 to 6x4
macroblocks each, GOPs of 15 to 30, a scene cut every four seconds on
average, one P or B slice in twenty with every macroblock skipped). The
CBR streams of the system tests run at a mean QP near 40 and the VBR streams
near 24 to 28.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Macroblock QPs inside a basic unit | one per cycle | no gap | `rc/target_flow`, `rc/target_latency` |
| Basic-unit decision | at most 16 cycles | 14 cycles at most | `rc/target_latency` |
| Slice QP after its request beat, engine idle | at most 128 cycles | 41 cycles | `rc/target_latency` |
| Back-to-back slices of 64 macroblocks or more, not held by the two-picture rule | no gap | no gap | `rc/target_flow` |
| Statistics records, pictures of 64 macroblocks or more | no stall | no stall | `rc/target_flow` |
| COMMIT, INIT and READ | at most 16 cycles | 6 cycles at most | every `rc/` test |
| CBR long-run rate | within 3% | 0.3% to 1.0% (0.6% and 1.7% in `make rc-rate`) | `rc/cbr_rate`, `make rc-rate` |
| CBR one-second windows | within 15% | 18.1% to 32.6% (16.8% and 20.2% in `make rc-rate`), missed | `rc/cbr_rate`, `make rc-rate` |
| CBR underflow, and overflow once stuffing is added | none | two underflows on one stream, missed; no overflow (in `make rc-rate` none on seed 1, four and two on seeds 2 and 3) | `rc/cbr_rate`, `make rc-rate` |
| VBR long-run rate | within 5% | 1.5% to 3.6% (0.7% to 4.0% in `make rc-rate`) | `rc/vbr_rate`, `make rc-rate` |
| VBR underflow at the peak rate | none | none | `rc/vbr_rate`, `make rc-rate` |
| Constant QP | exact QPs | exact on every stream | `rc/cqp_exact` |
| Through Akebia-EC: CBR long-run rate | within 3% | 0.4% (CAVLC), 0.7% (CABAC); 0.1% to 0.7% on seeds 1 to 3 | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: CBR one-second windows | within 15% | 13.7% (CAVLC), 13.4% (CABAC); 7.8% to 13.7% on seeds 1 to 3 | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: CBR underflow, and overflow once stuffing is added, from the NAL bytes | none | none, and every reported CPB and stuffing equal to the one from the NAL bytes | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: VBR long-run rate, and underflow at the peak rate | within 5%, none | 1.1% (CAVLC), 1.2% (CABAC); 0.2% to 1.5% on seeds 1 to 3; no underflow | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac`, `make sys-long` |
| Through Akebia-EC: constant QP | exact QPs | exact | `sys-rate/rate_cavlc`, `sys-rate/rate_cabac` |
| Through Akebia-EC: packets and statistics equal to the encoder's model, decisions equal to the engine's model, streams decoded by ffmpeg | every one | every one in the four system tests, with a rejected descriptor and an aborted slice in `sys/errors` | `sys/NAME`, `ffmpeg/sys_NAME` |
| Synthesis at 480 MHz, ASAP7 slow corner | no negative slack | +145.0 ps by the layout estimate, +17.5 ps by ideal clock; 71,106 cells, 30,461 um2 | `make synth-rc` |
| Layout of each unit at 480 MHz, slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative setup or hold slack | 7 of 7 met (six units and the issue-sums queue); worst setup +42.4 ps (`akb_rc_fb`, WC), worst hold +11.9 ps (`akb_rc_bu`, BC); 0 DRC, 0 unrouted, every port with a minimum and a maximum delay | `make pnr` |
| Routed netlist of each unit equal to its RTL | proved | 7 of 7 proved | `make pnr` |
| Synthesized netlist under the top-level testbench, and from unknown state through reset | pass, every control output known | `rc/mix` and `rc/reset_mid` match the model, with the same summary and command timing as in RTL; every control output known in and after reset | `make gate` |
| In-flight queue: order, count, marks | proved | unbounded at depths 2, 4 and 8 | `make formal` |
| Feedback accounting: every record counted once, job order, done counts | proved | unbounded with 2 and 4 slices in flight | `make formal` |
| Line and branch coverage of `rtl/rc` | 90% | 98.8% of lines, 96.6% of branches | `make coverage` |
| Mutants | 12, each caught | 10 killed, M34 proved equivalent, M36 waived | `make mutants` |

### Known issues

- In the engine's own rate cases the one-second windows of CBR streams miss
  the 15% target (18.1% to 32.6% in `rc/cbr_rate`, 16.8% and 20.2% in
  `make rc-rate`, up to 41.2% on its seeds 2 and 3), and CBR streams
  underflow their CPB (twice on one stream of `rc/cbr_rate`, four and two
  times on one stream each of `make rc-rate` seeds 2 and 3), while the
  long-run rates hold within 1.7%. These cases cut the scene in one picture
  of fifty with basic units off, and the worst windows and the underflows
  follow cuts on I pictures, which a picture plan cannot see coming. Two
  changes of the specified algorithm were made against the window miss
  (rows RL4 and RL5 of the review table), which took the worst window of the
  model alone from 28.8% to 20.2% on seed 1, and the miss stands. Through
  Akebia-EC, with a cut every four seconds on average, every CBR window
  holds within 13.7% on seeds 1 to 3.
- The rate figures of the short RTL runs move by several points when the
  timing of the traffic changes. The basic-unit decision took one cycle more
  after the last synthesis fix, which moved the worst window of
  `rc/cbr_rate` from 23.1% to 32.6% and brought its underflows, and moved the
  worst VBR stream of `rc/vbr_rate` from 5.3% (a miss) to 3.6%.
- Akebia-RC is laid out unit by unit like the encoder (`make pnr`,
  `syn/README.rst`), so the paths between its units and the top level's own
  logic (reset synchronizer, idle flag and the five short queues) are not laid
  out, and the port delays stand in for the neighbours. The routed netlists
  are not simulated.
- The coverage of `rtl/rc` leaves out the runs of `rc/cbr_rate` and
  `rc/vbr_rate`, which end on their rate targets under Verilator before
  their coverage is written. No line is excluded. `rc/vbr_rate` passes in the
  simulator on seed 1 (3.6% at most), but under Verilator, whose random
  gaps and backpressure differ, its stream s3 runs 8.1% over its rate.
- Under Verilator, which starts every flop at zero, the block's assertions
  are switched off until the testbench's first reset, because the
  synchronized reset has no falling edge before it.
- The engine matches statistics records by stream and macroblock address
  alone, because the encoder's records carry no slice identity. When the
  encoder rejects the descriptor of a picture's only slice and the next slice
  in request order is the first of the stream's next picture, the lost slice
  takes that picture's records and the next picture is retired as lost in
  its place (row RL7 of the review table). The system test places its
  rejected descriptors where this cannot happen.
- The CBR streams of the system rate tests run at a mean QP near 40, above
  the range where the content model's bits halve every 6 QP (P and B
  macroblocks fall 1.2 to 1.4 times per 6 QP there), because each stream's
  rate is calibrated on its first 24 pictures and the content then moves.
- The system testbench runs only at the blocks' default parameters and has
  no Verilator build, so it adds nothing to the coverage figures. Its
  testbench reuses the two block testbenches' classes by import, and its
  scenario shares the configuration and rate figure code of the engine's own
  scenario (`dv/rc/env/akb_rc_figures.c`).
- Only seed 1 of each test runs in CI.
