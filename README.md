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
- Fine timing by the pseudo-multipath combined metric and a sign-quantized
  preamble cross-correlation for first-arrival placement.
- Carrier offset over +/-2 subcarriers from both lags, per-stream derotation.
- Shared continuous-flow 256-point FFT, least-squares channel estimate,
  pilot tracking of common phase and timing drift with symbol slip.
- FRAME records released a fixed `DECISION_LATENCY` (17,000 cycles) after
  the decided last preamble sample, and SYMBOL records with 200 equalized
  subcarriers.
- APB4 register file with per-stream configuration, counters, interrupt
  and the firmware-written preamble table. The register header is
  `sw/fmg_ofdmrx_regs.h`.

The specification is `doc/interface.rst`, the design review table is
`doc/design_review.rst`, and the design notes are in `doc/design.rst`.

## Running

The test command, as CI runs it:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (1, 8 and 32 streams, 12 and 16 bits) |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, or an undriven or multiply driven net |
| `make test` | unit tests, model self-tests and top-level tests, ending with `N passed, N failed` |
| `make coverage` | line, branch and cover-point coverage over the unit and top-level tests |
| `make formal` | SymbiYosys proofs of ordering, ownership and accounting at small sizes |
| `make mutants` | the mutant table in `dv/mutants/table.rst`, deliberate one-line test bugs applied to copies |
| `make synth` | ORFS synthesis of the full design on ASAP7 and a slow-corner timing report (not in CI) |
| `make pnr` | ORFS layout of one unit at reduced size from the same config and SDC, by default `fmg_correlator` at 8 streams, because the full design is far past 40,000 cells (not in CI) |
| `dv/tb/targets.sh` | the long target runs, parts in parallel (not in CI) |

CI runs `.ci/run`, which installs what is missing (Debian packages, NumPy,
SciPy and pytest) and then runs the command above. A test listed in
`dv/known_failures.txt` is reported but does not fail `make test`.

## Results

Measured on this tree unless a row says otherwise. Each figure names the
command that produced it.

| Figure | Target | Measured | Command |
|---|---|---|---|
| RMS start error against the model, SUI-3, 10 dB | within 1 sample, 2,000 frames on each of 4 streams | design 0.740, model 0.740 samples, over 500 frames on each of 4 streams | `dv/tb/targets.sh target_sui3 0 9 3` |
| Starts inside the ISI-free window, SUI-3, 10 dB | at least 99% | 99.85% (1,996 of 2,000 frames found, design and model alike) | `dv/tb/targets.sh target_sui3 0 9 3` |
| Decision latency under 32-stream load | one constant, no variation | every FRAME of `aligned32` and `load32` (64) at exactly 17,000 cycles | `make -C dv/tb test TESTS="aligned32 load32"` |
| Residual CFO, SUI-3, 10 dB | at most 2% of the spacing | RMS 0.445%, worst frame 3.0% (fixed channel); the mobile case was not run through the design at scale | `dv/tb/targets.sh target_sui3 0 9 3` |
| Dropped samples, 32 streams at 11 Msps | none over 200 frames each | none over 2 frames each (`load32`) | `make -C dv/tb test TESTS=load32` |
| Line and branch coverage | 90% each | 99.3% lines, 98.9% branches, 46 of 53 cover points | `make coverage` |
| Formal proofs | pass | 13 of 13 (bounds in `formal/README.rst`) | `make formal` |
| Mutants | all killed, at most two waived | 28 killed, 2 waived with reasons, of 30 | `make mutants` |
| Clock at the ASAP7 slow corner, after synthesis | 425 MHz (2,353 ps), no negative slack | worst setup slack -433.8 ps in the fine-timing engine (16 endpoints), every other unit met, worst hold slack +47.7 ps, on the RTL before the plateau hold and the CFO queue | `make synth` |
| Size after synthesis, 32 streams, 16 bits | | 1,038,307 cells, 297,002 um2, 251 RAM macros | `make synth` |
| Simulation speed | | 94,000 cycles/s at 1 stream, 45,000 at 8, 16,000 to 19,000 at 32 | `make -C dv/tb test` (`build/tb/results.txt`) |
| Target run time | | about 4 minutes a part of 200 frames, 10 parts in 16 minutes on 3 cores | `dv/tb/targets.sh` |

## Known issues

Each line is an open problem with its reason. None of them is hidden by a
test: the failing tests stay in the suite.

- The far-path scan is not built. The quality bit `far` is always 0, so a
  SUI-6 frame whose stronger echo hides the first path is reported at the
  placement the first-arrival rule gives (112 samples late at 8 Msps, 128 at
  11 Msps) without a flag. The scan needs about 330 more cycles a job and a
  third job buffer to stay within the 300-cycle budget.
- Top-level `echo` fails: on the SUI-6 stronger-echo case the design counts
  one false detection on stream 1 where the model counts none. Both real
  frames are found and match.
- Top-level `levels` fails: the stream 24 dB below full scale misses the
  equalized-carrier peak bound (about 45 LSB RMS and 450 LSB peak against 64
  and 256), because the FFT's fixed 1/16 scaling leaves a weak stream few
  bits. A block-floating-point FFT or an input gain per stream would fix it.
- The target runs are shorter than the targets ask: 500 frames on each of 4
  streams instead of 2,000, and the no-drop run at 32 x 11 Msps over 2
  frames a stream instead of 200. The mobile 277.8 Hz case was run through
  the model only (4 parts): 99.5% to 100% of starts ISI-free and a worst
  residual CFO of 2.54%, which misses 2% in one frame.
- Residual CFO misses 2% in single frames: the worst of 2,000 SUI-3 frames
  was 3.0% (RMS 0.445%), a deep fade that the model also gives, so it is
  limited by noise. The target is met as an RMS and missed per frame.
- In the SUI-3 target run 84 of 7,947 SYMBOL records and 30 FRAME quality
  fields (the metric level and the low flag) differ from the model beyond
  the stated bounds. Most are symbols whose faded pilots make the sign
  decision or the common phase ambiguous, so that design and model settle
  differently. The model does not yet flag such records the way it flags
  ambiguous starts, so `targets.sh` reports these parts as failing.
- Seven cover points are not hit, listed with reasons in
  `dv/coverage/known_shortfalls.txt` (a restart with work in flight at the top
  level, a flush on disable at the top level, a late decision at the top
  level, a restart while tracking at the top level, and three stale-item
  cases in the unit tests).
- Subcarriers +1 and -1 take `H(+-2)`, which leaves an error of about
  2 pi BACKOFF / 256 rad on them even on a clean channel. Interpolating
  across DC would remove it.
- The pilot timing estimate reaches only about +/-0.73 sample before the
  +/-88 pair wraps, so a drift above about 0.1 sample a symbol is not
  tracked.
- The single-stream matrix of SUI-1 and SUI-3 at 10 and 30 dB, both rates
  and every prefix is not complete at the top level: SUI-1 at 10 and 30 dB,
  SUI-3 at 30 dB and 11 Msps at 1/4, 1/8 and 1/32 have no single-stream case.
- The fine-timing engine reads the arrival cycle of the decided last
  section-B sample from its buffer. When the metric peak lies at the late
  edge of the search and the first arrival is also late (more than
  `d^ + S`), that sample lies beyond the snapshot. This was found by
  reading the design and has not been seen in a run.
- At S = 32, E = 48, a 1/4 prefix and 11 Msps the 32nd queued job still
  needs a sample about 997 samples old against the 1,024 kept, so history
  retention has almost no margin. No test overwrites a job's samples.
- A restart in the middle of a frame's symbols can give a false FRAME at the
  burst's end, after which the stream can miss its next real frame.
- The fine-timing metric tree does 40-bit additions in one stage and the
  cross-correlation two 18-bit additions in one stage. Neither has been
  checked against the 425 MHz clock.
- The fine-timing engine misses 425 MHz after synthesis by 433.8 ps on 16
  endpoints (first attempt). The path runs from the metric state register
  through a gate driving 49 loads to the read address of the 16 clean-copy
  buffer macros, and registering that address is the planned fix. The
  register file's APB read decode (+23.9 ps) and the equalizer's bank read
  address (+84.6 ps) have little margin.
- `make pnr` lays out one unit at reduced size from the same config and SDC,
  by default `fmg_correlator` at `NUM_STREAMS=8`, because the full design is
  far past 40,000 cells. It has not been run, and the synthesized netlist has
  not been simulated from X in Icarus.
- The output buffer keeps its pending FRAME headers (4,928 bits) in flops
  outside the RAM wrappers, and the NCO sine tables are 16 kbit each, so
  synthesis runs with `SYNTH_MEMORY_MAX_BITS` raised to 16,384.
