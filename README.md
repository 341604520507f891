# Flamingo-OFDMRX

Flamingo-OFDMRX is a 32-stream OFDM downlink synchronizer and equalizer for
256-point WirelessMAN-OFDM carriers of 7 and 10 MHz. It takes channelized
samples, finds each stream's frame start exactly to the input sample,
estimates the carrier offset and delivers equalized subcarriers with
per-subcarrier reliability. It runs on one 425 MHz clock and targets ASAP7.

```
 AXI4-Stream in --> ingress --> slot scheduler --+--> dual-lag correlator --> CFO estimate
 (TID, time)        FIFOs       context store     |          |                  |
                                 history RAM <----+          v                  v
                                     |                 fine-timing engine <-----+
                                     |                       |  (decision, FRAME release)
                                     v                       v
                      window reader + NCO derotator --> FFT 256 --> channel estimator --> equalizer --> output buffer --> AXI4-Stream out
                                     ^                                   | (symbol slip)
                                     +-----------------------------------+
 APB4 --> register file, preamble table RAM (the FFT builds the time-domain reference)
```

## Features

- 1, 8 or 32 streams (`NUM_STREAMS`) in a fixed 32-slot round, samples of
  12 to 16 bits (`SAMPLE_W`) in s2.13 with rounding.
- AXI4-Stream input with a 5-bit TID and 64-bit sample time, no
  backpressure; every beat is accepted or counted.
- Dual-lag (64 and 128) delayed-autocorrelation detection with windows of
  192 + CP and 128 + CP, compared by cross-multiplication without a divider.
  Detection keeps running while a frame is tracked, so a real preamble
  replaces a false frame.
- Fine timing by the pseudo-multipath combined metric and a sign-quantized
  preamble cross-correlation for first-arrival placement, with a far-path
  scan of up to 224 lags that places a frame on a first path beyond the
  prefix and flags it (`far`).
- Carrier offset over +/-2 subcarriers from both lags, per-stream derotation.
- A per-frame power-of-two window gain ahead of the shared continuous-flow
  256-point FFT, so weak streams keep their precision, least-squares
  channel estimate interpolated across DC, and pilot tracking of common
  phase and timing drift with symbol slip.
- FRAME records released a fixed `DECISION_LATENCY` (26,400 cycles) after
  the decided last preamble sample, and SYMBOL records with 200 equalized
  subcarriers.
- APB4 register file with per-stream configuration, counters, interrupt
  and the firmware-written preamble table. The register header is
  `sw/fmg_ofdmrx_regs.h`.

The specification is `doc/interface.rst`, the design review table is
`doc/design_review.rst`, the design notes are in `doc/design.rst` and the
verification plan is in `doc/verification.rst`.

## Running

The test command, as CI runs it:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (1, 8 and 32 streams, 12 and 16 bits) |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, or an undriven or multiply driven net |
| `make test` | unit tests, model self-tests and top-level tests side by side, ending with `N passed, N failed` |
| `make coverage` | line, branch and cover-point coverage over the unit and top-level tests |
| `make formal` | SymbiYosys proofs of ordering, ownership and accounting at small sizes |
| `make mutants` | the mutant table in `dv/mutants/table.rst`, deliberate one-line test bugs applied to copies |
| `make synth` | ORFS synthesis of the full design on ASAP7 and a slow-corner timing report (not in CI) |
| `make pnr` | ORFS layout of one unit at reduced size from the same config and SDC, then `make pnr-check` (not in CI) |
| `make pnr-check` | reads a layout run's own reports and fails on a missing report, an unrouted net, a router DRC violation or negative setup or hold slack |
| `make gates` | the one-stream netlist from X through reset in Icarus, then one top-level test in Verilator (not in CI) |
| `make gates-macros` | the RTL with the ASAP7 macro models through the gate-level test's case (not in CI) |
| `dv/tb/targets.sh` | the long target runs, parts in parallel (not in CI) |

Job counts follow `nproc` and can be set with `TEST_JOBS`, `JOBS`,
`LINT_JOBS`, `FORMAL_JOBS`, `COV_BUILD_JOBS`, `COV_RUN_JOBS` and
`MUTANT_JOBS`. CI runs `.ci/run`, which installs what is missing (Debian
packages, ccache, NumPy, SciPy and pytest) and then runs the command above.
A test listed in `dv/known_failures.txt` is reported but does not fail
`make test`.

## Results

Each figure names the command that produced it and the tree it ran on. The
final tree is the one this README ships with. The test, coverage, formal,
mutant and CI figures come from `.ci/run` on the final tree.

| Figure | Target | Measured | Command |
|---|---|---|---|
| RMS start error against the model, SUI-3, 10 dB | within 1 sample, 2,000 frames on each of 4 streams | design 2.044 and model 2.044 samples over the 7,980 of 8,000 frames both found, the same on every frame. One frame with `far` set on a sidelobe lies 169 samples early, and without it the RMS is 0.774 | `dv/tb/targets.sh target_sui3 0 39 4` on commit 19ca627 |
| Starts inside the ISI-free window, SUI-3, 10 dB | at least 99% | 99.77%, design and model alike, same run | `dv/tb/targets.sh target_sui3 0 39 4` |
| The same, mobile SUI-3 at 277.8 Hz, 10 dB | | design and model alike: 7,974 of 8,000 frames found, RMS start error 2.287 samples (one frame with a false `far` 192 samples early, 0.778 without it), 99.69% ISI-free | `dv/tb/targets.sh target_mobile 0 39 4` on commit 19ca627 |
| Decision latency under 32-stream load | one constant, no variation | every FRAME of the no-drop run (6,400) and of `aligned32`, `load32` and `aligned32_far` at exactly 26,400 cycles | `dv/tb/targets.sh target_nodrop 0 9 3`, `make -C dv/tb test TESTS="aligned32 load32 aligned32_far"` |
| Residual CFO, 10 dB | at most 2% of the spacing | SUI-3: RMS 0.429%, 99.9th percentile 2.11%, worst 3.04% over 7,980 frames. Mobile SUI-3: RMS 0.508%, 99.9th percentile 2.24%, worst 3.05% over 7,974 frames. Design and model alike. Missed per frame (known issues) | the two runs above |
| Equalized-carrier error by level, SUI-1, 30 dB | within 64 LSB RMS and 256 LSB peak | worst record RMS and peak at 0, -9, -18, -27, -36, -45, -54 and -63 dB: 12.6/50, 10.0/34, 11.4/59, 9.1/37, 12.0/38, 15.8/115, 10.8/38 and 9.3/39 LSB. Frames were found at every level, so the sweep did not reach a level where detection stops | `make -C dv/tb test TESTS=level_sweep` |
| Dropped samples, 32 streams at 11 Msps | none over 200 frames each | none: 32 streams at 11 Msps, 200 frames each (1,056-sample frames of preamble, FCH and one symbol at a 1/32 prefix, gaps of 700 to 763 samples), 6,400 of 6,400 frames found and matched | `dv/tb/targets.sh target_nodrop 0 9 3` |
| Tests | all pass | 83 passed, 0 failed, with `slip11` and `level_rise` reported as the two known failures | `make test` |
| Line and branch coverage | 90% each | 98.8% lines (644 of 652), 98.8% branches (1,239 of 1,254), 52 of 53 cover points, over the 1- and 8-stream builds | `make coverage` |
| Formal proofs | pass | 13 of 13 proofs and their four concurrent-SVA simulations (bounds in `formal/README.rst`) | `make formal` |
| Mutants | all killed, at most two waived | 37 killed and 2 waived with their reasons, of 39 (deliberate test bugs on copies, `dv/mutants/table.rst`) | `make mutants` |
| Clock at the ASAP7 slow corner, after synthesis | 425 MHz (2,353 ps), no negative slack | the full design was not synthesized again. The fine-timing engine alone, on the tree with registered metric read addresses and before the far-path scan, has a worst setup slack of -317.5 ps on 16 endpoints (was -433.8 ps) and a worst hold slack of +67.2 ps, with 420,333 cells and 77,222 um2 | the flow's `synth` step with `DESIGN_NAME=fmg_fine_timing` from `syn/config.mk`, timed by `syn/synth_timing.tcl` |
| Layout, `fmg_ingress` at 32 streams | every net routed, no DRC, no negative slack | 2,065 cells, routed with 0 DRC violations, worst setup slack +1,313 ps, worst hold slack +0.8 ps (worst over the slow and fast corners) | `make pnr PNR_TOP=fmg_ingress PNR_PARAMS="NUM_STREAMS 32" PNR_VARIANT=pnr_ingress_s32` |
| Layouts of small units | every net routed, no DRC, no negative slack | `fmg_ref_ram` 103 cells, setup +1,488 ps, hold +35.2 ps. One FFT SDF stage (DELAY 128) 748 cells, +1,252 / +17.0 ps. `fmg_ft_queue` 98 cells, +1,497 / +7.6 ps. `fmg_fft_reorder` 749 cells, +1,259 / +20.8 ps. `fmg_out_buf` at 8 streams 10,478 cells (15,201 placed, 12 macros, 153 minutes of flow), +392.1 / +2.0 ps. All routed with 0 DRC on commit 19ca627. The slack is the worst over the slow and fast corners | `make pnr PNR_TOP=fmg_ref_ram PNR_PARAMS="" PNR_VARIANT=pnr_ref_ram CORE_UTILIZATION=20`, and likewise `PNR_TOP=fmg_fft_sdf_stage PNR_PARAMS="DELAY 128 IN_W 19 MINUS_J 0"`, `PNR_TOP=fmg_ft_queue`, `PNR_TOP=fmg_fft_reorder` and `PNR_TOP=fmg_out_buf PNR_PARAMS="NUM_STREAMS 8"` |
| RTL with the ASAP7 macro models | passes | `single_smoke` (1 stream) and `aligned32` (32 streams) pass | `make gates-macros`, `make gates-macros GATES_STREAMS=32 GATES_TEST=aligned32` |
| Simulation speed | | 10,000 to 19,000 cycles/s a run with five runs side by side on a loaded 8-core machine | `make -C dv/tb test` (`build/tb/results.txt`) |
| Target run time | | `target_sui3` and `target_mobile`, 40 parts (8,000 frames) each, side by side with 4 jobs each, in about 100 minutes, and `target_nodrop` 10 parts in 13 minutes with 3 jobs, on the shared 8-core machine | `dv/tb/targets.sh` |
| CI time | half an hour | 21 minutes on this 8-core machine with a synthesis and a layout running beside it | `.ci/run` |

## Known issues

Each line is an open problem with its reason. None of them is hidden by a
test: the failing tests stay in the suite.

- The far-path scan flags a first path only when it is at most 3 dB below
  the strongest near path, because both 64-tap halves must reach half of
  the near peak to keep the sidelobes out. A weaker first path keeps the
  near placement without a flag. A first path close to 128 samples ahead
  adds its replica to the near peak, so `far` can be missed there. In a
  floating-point walk of SUI-6 at 10 dB (about 95 frames a case) `far` was
  set on a sidelobe ahead of the first path in up to 3 frames (8 Msps, 1/8
  prefix), placing the start about 137 samples early. The stated-length
  target runs set `far` on a sidelobe in 1 of 7,980 SUI-3 frames and 1 of
  7,974 mobile frames, 169 and 192 samples early, and the model does the
  same. Those two frames take the RMS start error from about 0.78 to 2.0
  and 2.3 samples.
- Under aligned load a far frame start leaves the history before its job
  reads it, and the FRAME then carries `far` and `lost` at the near peak.
  At 11 Msps, a 1/4 prefix and a first path 220 samples ahead this happens
  from the 10th of 32 aligned jobs, and at 8 Msps with a path 160 ahead from
  the 25th. A time-only ring of the evicted entries would remove it.
- History retention keeps 16 samples of margin for the 32nd aligned job at
  the 300-cycle job budget (about 27 at the measured 286 cycles), at S = 32,
  E = 48, a 1/4 prefix and 11 Msps.
- The fine-timing engine missed 425 MHz after synthesis by 317.5 ps on 16
  endpoints (engine alone, second attempt, on an older tree). For the third
  attempt the metric's address flops carry a keep attribute, so that the
  two copies' equal low bits cannot be merged into one flop, but the
  engine has not been synthesized again: the flow's hierarchical mode
  crashes (signal 11 in `opt_clean`), and flat runs of the full design and
  of the engine did not finish within an hour on the loaded machine. A
  reduced netlist of the metric and its buffers alone keeps all 32 address
  flops and meets timing at the macro pins (+1,591.7 ps), where each
  address bit drives 16 macro pins from one gate with a slew of about
  1.1 ns before buffering. The full design has not been synthesized since
  the plateau hold and the CFO queue were added.
- The fine-timing snapshot keeps the history column's stale time, arrival
  and sample bits for span positions before a stream's first sample since
  reset (the samples themselves read as zero). A frame whose start lies
  before that sample would report a wrong time. The history read check
  leaves those positions out.
- A stream does not search from a plateau's first sample to its decision
  (about 900 samples at 11 Msps with a full job queue), and it is blind for
  255 + CP samples after a tracked frame's last window. A preamble whose
  section A ends in either interval is missed, which includes frames with
  no gap between them. While a frame is tracked, a preamble more than 12 dB
  weaker than it is not detected.
- A frame replaced by a newer one keeps the stream's epoch, so a slip that
  its last started window posts late can move the new frame's windows by
  one sample, and that window's end can set STATE to SEARCH while the new
  frame is read. The 4-bit epoch can also wrap back to a live item's value
  after 16 restarts while the item waits.
- Residual CFO misses 2% in single frames, after two attempts. Through the
  design at the stated length the worst frame is 3.04% (SUI-3) and 3.05%
  (mobile), with an RMS of 0.429% and 0.508% and a 99.9th percentile of
  2.11% and 2.24%. The first attempt weighted the lag-64 estimate in at
  1/8. The second evaluated sums at `d_pk`, a lag-192 sum over section A
  and a lag-128 refinement inside the fine-timing job on about 10,000
  model frames of each case (by a script that is not kept), and none gained
  more than 0.2%. The worst frames lie at 2 to 8 dB effective SNR with the
  first peak in place, so the limit is noise in deep fades, and in the
  mobile case the fading alone moves a frame's apparent offset by up to
  1.98% with no noise. Only an estimate of section A against section B on
  the known table gains (about 2.0% and 2.3% worst at ideal timing), and it
  would be a new datapath.
- The stated-length target runs ran on commit 19ca627. The changes since
  then leave FRAME records as they were (the NCO table halves were proved
  equivalent and the far accumulators only lost an unused bit) and change
  SYMBOL records only through the equalizer's symmetric saturation. Of
  their 80 parts, 40 failed on SYMBOL records: 52 window-time differences
  after ambiguous slip decisions (now marked ambiguous by the model, and
  the parts rerun pass), one record with a pilot clamped at -8 (a design
  fault, fixed, and that part now passes), and phase and edge-carrier
  differences that follow from the CFO and `frac` bounds (below). The
  whole runs have not been repeated on the final tree.
- About 7% of SUI-3 10 dB SYMBOL records are marked ambiguous by the model
  (a faded pilot, a sign decision within 2^-4 of its axis, a pair angle
  next to its wrap, or a phase carried from an ambiguous record) and are
  checked for window and order only, and windows after an ambiguous slip
  decision for order only.
- The cover point `stale_both_in_one_cycle` is not hit: `restart_all_in_job`
  and `restart_pair_in_job` give stale jobs and stale decisions, but never
  in the same cycle, and the ports do not show the engine's timing needed
  to line them up. A proof on the engine alone would settle whether it can
  happen (`dv/coverage/known_shortfalls.txt`).
- `slip11` (250 ppm at 11 Msps, exact windows) fails: the design applies
  a slip to the window right after the one that called it, and the model
  to the window after next. The specification disagrees with itself here.
  Its rule (a slip reaches the first window whose read has not started
  when it is posted) gives the next window when windows are read as they
  complete, because a SYMBOL header leaves about 1,000 cycles after its
  window's last sample and the next window completes about 11,000 cycles
  later, but its next sentence says the window after next at 11 Msps. The
  rule needs the read-start and posting times stated so that the model can
  follow windows read back to back after a FRAME leaves. Pilot drift is
  tracked only below `5 / (22 L)` sample a symbol, with `L` the slip lag,
  and noise narrows it.
- A frame whose level rises after its first peak saturates the gained
  window samples from a rise of about 10 to 18 dB. The specification
  states that clamp, the derotator's and the equalizer quotient's, and the
  model applies them. `level_rise` (symbols 12 and 20 dB above their
  preamble) fails for two reasons found by probes. The block counts the
  window derotation phase from the section-B window's start where the
  specification counts it from the sample index, which is invisible until
  samples clip, and then clips other components than the model. And the
  model re-enters search 16 samples after the last window where the block
  does so about 2 after, so the last loud samples of a burst stay in the
  cleared sums and, with no power floor in SEARCH, the block reports a
  false FRAME and a few garbage SYMBOL records about 300 samples after the
  burst. With both changed in a copy of the model the case passes within
  its bounds (20 LSB RMS, 97 peak).
- The specification does not say whether SYMBOLS and FRAMES count a record
  or a FRAME header that a restart discards, and the testbench accepts
  either.
- `make pnr` has laid out `fmg_ingress` (32 streams), `fmg_out_buf` (8
  streams), `fmg_ref_ram`, one FFT SDF stage, `fmg_fft_reorder` and
  `fmg_ft_queue`. `fmg_cfo` (21,942 cells) reached global routing but did
  not finish in the time available on the shared machine, with hold slack
  near +0.1 ps after clock-tree synthesis on a path from an input port
  into a RAM macro. `fmg_correlator` is 83,983 cells even at 1 stream and
  `fmg_history` at 8 streams 109,933, and the channel estimator and the
  fine-timing engine are further past what the flow routes here, so they
  would need to be laid out by smaller sub-units.
- `random32` stream 15 run alone in the 1-stream build reports one false
  detection (FALSE 1) where the model has none. It has not been traced.
- `make gates` has not completed. The one-stream synthesis now keeps its
  module hierarchy for ABC but has not been run, and a Verilator build of a
  gate netlist took 36 s for 9,854 cells and did not finish in 16 minutes
  for 100,000, so the top-level test of the one-stream netlist (600,000 to
  900,000 cells) is estimated to be beyond this machine. Icarus ran 400
  cycles of a 100,000-cell netlist in 7.5 minutes. The RTL built with the
  ASAP7 macro models passes `single_smoke` and `aligned32`
  (`make gates-macros`).
- The output buffer keeps its pending FRAME headers (4,928 bits) in flops
  outside the RAM wrappers. Each NCO lane reads the two 8-kbit halves of
  its sine table, and synthesis still runs with `SYNTH_MEMORY_MAX_BITS`
  raised to 16,384. The single-port RAM wrapper keeps a hold register and
  mux behind every macro, about 27% of the history's cells, which the
  history never uses.
