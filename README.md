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
routed netlist equal to its RTL. `make gate` runs the synthesized full netlist
under the top-level testbench and checks from an unknown start that every
control output is known in and after reset. `make regress` runs every
top-level test on seeds 1 to 10. The simulator, synthesis, the router and the
equivalence checker are named only in `tools/`.

The full design has about 157,000 cells, more than one layout takes, so
`make pnr` lays it out unit by unit from one `syn/pnr/config.mk` and one
`syn/pnr/constraints.sdc`: `akb_ingress` (with the neighbor RAMs),
`akb_mb_store` (with the store RAMs), `akb_hdr_writer`, `akb_cavlc`,
`akb_cabac_bin`, `akb_cabac_ctx`, `akb_cabac_bae`, `akb_assembler`, `akb_regs`
and `akb_fifo` at its widest and deepest instance (95 bits, 32 entries), each
at the parameters of the full-size top. No unit needed a reduced size.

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
