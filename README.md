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
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on every shipped build,
`make elab` reads the design into Yosys and checks for latches, loops and
undriven or multiply driven nets, and `make test` runs the unit and
top-level tests. `make mutants` runs the mutant table (deliberate test
bugs). CI runs `.ci/run`, which installs the tools it needs first.

## Results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

