Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it and reported only faults they
could show. A second reading of the plan added the cases marked R2, and the
first target run added R3. The far-path scan (R4) and the search while a
frame is tracked (R5) were reviewed the same way before their RTL was
written, and R6 to R8 list faults found while building and testing. R9-1
is a fault found by testing, and the rest of R9 comes from the review of
its fix, the output buffer's FRAME queue, before its RTL was written. R10
comes from the review of the output buffer's discard of a replaced frame's
late SYMBOL records, before its RTL was written. Each
row gives the failing case, its severity, the fix now in the specification,
and the test or run that covers it. A row whose cover is not yet in place
says so, and the README lists it among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Correlator windows of 64 and 128 samples leave a 33-position plateau
       at a 1/8 prefix, so the start is picked by noise.
     - high
     - Windows of 128 + CP (lag 128) and 192 + CP (lag 64). A second history
       column at phase ``n - CP`` gives the leaving taps.
     - Correlator unit test (every prefix, sums and best index against the
       reference) and the top-level ``single_cp4`` to ``single_cp32``.
   * - 2
     - A 640-sample history cannot serve 32 simultaneous decisions, and a
       frame's first sample was overwritten before its job was posted.
     - high
     - 1,024-sample history with input-time and arrival bits per entry, a
       four-sample job datapath, at most 300 cycles a job (310 since XC-7).
     - Top-level ``aligned32`` (32 aligned streams at 11 Msps and 1/4
       prefix) and ``single_smoke`` check every FRAME start time against the
       input time of that sample.
   * - 3
     - The decision latency constant ignored how far the decided sample can
       lie before the posting sample, and an FCH record could beat its own
       FRAME.
     - high
     - ``DECISION_LATENCY`` covers (2S + E + 16) samples at 8 Msps, 32 jobs
       and the pipelines. Symbol windows are read only after the FRAME has
       left.
     - Every top-level test checks the latency of every FRAME and the
       per-stream record order. ``aligned32`` and ``load32`` do so under
       32-stream load, and ``single_rate8`` at 8 Msps.
   * - 4
     - A restart meets a queued job, a window, a slip or a record of the old
       frame, which then disturbs the new one.
     - high
     - A per-stream epoch carried by every item. Stale items are discarded
       and counted. Table writes and BUILD only while idle.
     - Top-level ``restart`` (one stream restarted while the others run,
       preamble right after it), register unit test (table write refused
       when not idle), and the stale-item cases of the fine-timing, window
       reader and output buffer unit tests. The top-level ``restart_states``
       restarts a stream in every state under traffic, and
       ``restart_all_in_job``, ``restart_slip``, ``random8`` and
       ``random32`` restart streams with work in flight.
   * - 5
     - FRAME headers had nowhere to wait when the sink stalls, so one was
       lost or changed under ``tvalid``.
     - high
     - FRAMEs wait per stream (one pending FRAME a stream, then the queue
       of R9-1) and take the next beat boundary once due. Stalled FRAMEs
       are counted apart.
     - Output buffer unit test (random ``tready``, FRAMEs due in
       consecutive cycles), the top-level ``random_ready`` and
       ``long_stalls``, and the ``out_buf`` proofs with up to five FRAMEs
       of a stream: ``stable`` (unbounded), ``records`` (14 cycles),
       ``frames`` (16 cycles), and the random Verilator run of their
       harness. The header spacing they assume is proved on the engine
       (``ft_stale:spacing``, unbounded).
   * - 6
     - The first-arrival search saw the injected pseudo-path and started the
       window inside section A.
     - high
     - The pseudo-path is added only in the metric's section-B sums. The
       cross-correlation uses the clean samples.
     - Fine-timing unit test (1/8 prefix, two-path channel, alpha 1/2,
       lambda 33, and jobs where a wrong pseudo-path changes the start).
   * - 7
     - A first-arrival search reaching 128 lags early finds a replica of a
       path one half-period away.
     - medium
     - Early reach at most 48 lags. Beyond it the placement follows the rule
       inside the window, as the specification states.
     - Fine-timing unit test (reach limit and far paths) and the top-level
       ``echo`` (SUI-6 echo stronger than the first path), which expects the
       start on the first path with ``far`` set.
   * - 8
     - The section-A capture was anchored on the noisy lag-64 plateau and
       missed the lag-128 peak.
     - medium
     - No capture. The first peak is the best lag-128 position tracked
       through the plateau.
     - Correlator unit test (best index against the reference).
   * - 9
     - The pseudo-path strength ignored the stream's level, so weak carriers
       were swamped by it.
     - medium
     - The injected copy is also scaled by the exponent of the stream's
       measured RMS.
     - Top-level ``levels`` (levels spread over 24 dB) and ``level_sweep``
       (full scale down to -63 dB). The starts and the carriers match the
       model since the window gain (R6-2).
   * - 10
     - The target runs could not fit in CI.
     - medium
     - Short burst frames split over parallel fixed-seed runs, with the
       simulation speed measured first.
     - The README gives the measured speed and the target run
       (``dv/tb/targets.sh``) with its time.
   * - R2-1
     - A prefix change taken on entering search changes the leaving tap, so
       terms that were never added are subtracted and the sums stay wrong.
     - high
     - Entering search clears the sums and sets a correlator start index.
       Taps older than it read as zero.
     - Correlator unit test (clear in mid-stream) and the top-level
       ``prefix_change``.
   * - R2-2
     - A FIFO of FRAMEs in job order holds back a FRAME whose release cycle
       is earlier than the one ahead of it.
     - high
     - One pending FRAME per stream, each released by its own release
       cycle.
     - Output buffer unit test (FRAMEs due out of job order).
   * - R2-3
     - The section-B peak can replace the first peak in the wait state, so
       section B is predicted 320 samples late.
     - high
     - The first peak is frozen when the plateau ends.
     - Correlator unit test (samples above the threshold outside the
       plateau leave the best position unchanged).
   * - R2-4
     - A FRAME held by a stalled sink could split its own stream's SYMBOL
       record or overtake it.
     - high
     - A FRAME waits until every earlier record of its own stream has left.
     - Output buffer unit test (FRAME due while its own stream's record is
       stalled) and the ``out_buf:records`` proof.
   * - R2-5
     - With the SUI-6 echo stronger than the first path, the window can
       never see the first path, so the quality field cannot flag it.
     - medium
     - A far-path scan of up to 224 lags ahead of the metric peak sets
       ``far`` and places the frame start on the first path (rows R4).
     - Fine-timing unit test (far paths at both rates) and the top-level
       ``echo`` and ``sui6``.
   * - R3-1
     - In a faded SUI-3 frame at 10 dB the lag-64 metric crossed THR64 and
       dipped back under it for one sample, 73 to 139 samples before the end
       of section A. The plateau ended there, the first peak was that sample
       and about 2.4% of starts fell outside the ISI-free window.
     - high
     - The plateau ends only after 16 samples in a row below THR64, and the
       held samples still compete for the first peak. The change was
       analysed on the model before the RTL was changed.
     - Correlator and scheduler unit tests (the hold and the best position
       over held samples) and the SUI-3 target run (``dv/tb/targets.sh``).
   * - R4-1
     - The far scan's first rule took the earliest far lag whose 64-tap
       correlation reached ``C 2^-ARRIVAL_SHIFT``. The strongest path's own
       64-tap sidelobes reach 0.10 to 0.23 of ``C``, so SUI-3 at 10 dB set
       ``far`` in 27 to 120 of 200 frames and moved the start 49 to 224
       samples early.
     - high
     - Both 64-tap halves of the reference must reach ``C / 2`` at the same
       lag, at a fixed level. The replica 128 lags early fails on the first
       half. The price is that a first path is flagged only down to 3 dB
       below the strongest near path.
     - Fine-timing unit test (single strong path with the scan on, first
       path at 0.6 of the echo), the top-level ``sui6`` (standard tap
       powers, ``far`` never set) and the SUI-3 target run with the scan
       on.
   * - R4-2
     - The latency table left out the first job's snapshot of 210 cycles,
       which nothing overlaps. With 32 aligned jobs at 8 Msps, the peak at
       the early edge and a far arrival at -224 the decision came 72 cycles
       late.
     - medium
     - ``DECISION_LATENCY`` is 26,400 cycles with a row for the first
       snapshot.
     - Fine-timing unit test (at most 304 cycles a job on average at the
       largest settings, against 310) and the top-level ``aligned32_far``.
       The 8 Msps geometry of the worst case has no test of its own.
   * - R4-3
     - With 32 streams aligned at 11 Msps, a 1/4 prefix and a first path 220
       samples ahead, the far start sample ``F`` has left the history for
       jobs 10 to 32 (jobs 25 to 32 at 8 Msps with 160 samples).
     - medium
     - Not fixed. Such a FRAME sets ``lost`` and keeps the near placement,
       and the specification states the limit. A time-only ring of the
       evicted entries would remove it.
     - Fine-timing unit test (``lost`` on the last queued job). Listed
       among the known issues.
   * - R4-4
     - A first path 113 to 176 samples ahead of a stronger echo leaves its
       full 128-lag replica inside the near window, so the near arrival sat
       on no path.
     - medium
     - With ``far`` set the windows use the near peak, the lag of ``C``.
       A first path close to 128 lags ahead still raises ``C`` through its
       replica, so ``far`` can be missed there, as the specification states.
     - Fine-timing unit test (first paths 120, 136, 150 and 160 samples
       ahead).
   * - R5-1
     - Searching while a frame is tracked let the end of a burst start a
       plateau, so with SYMBOLS past the burst end a false FRAME replaced the
       real one in 11 to 16 of 20 runs.
     - high
     - A plateau starts in TRACK only while ``16 R128 >= R128t``, the
       tracked frame's R128 at its first peak.
     - Scheduler unit test (restarts inside a burst, then a real frame) and
       the top-level ``restart_burst``.
   * - R5-2
     - Leaving TRACK clears the sums, so a preamble that ends within
       255 + CP samples after the last window is read is missed.
     - medium
     - Not changed, because without the clear the burst-end transient would
       give false detections whenever SYMBOLS matches the burst. The blind
       interval is stated in the specification.
     - Listed among the known issues.
   * - R5-3
     - A restart inside a burst followed by a real frame 300 to 700 samples
       after the burst end missed it, because the sums were cleared again
       after the false job and no search runs in PLATEAU, WAIT_B or JOB.
     - medium
     - The sums run on after a false decision unless the prefix changed,
       and a false decision returns to TRACK while a tracked frame is open.
       The interval from a plateau's first sample to its decision stays
       blind and is stated.
     - Top-level ``restart_burst`` and ``restart_all_in_job``. Listed among
       the known issues.
   * - R5-4
     - A frame found while an earlier frame's windows were still due ran
       both frames' windows on one stream.
     - medium
     - Every found decision drops the earlier frame's windows that have not
       started.
     - The top-level ``restart_burst`` and ``restart_all_in_job``.
   * - R5-5
     - The replaced frame keeps its epoch, so its late slip can move the new
       frame's windows by one sample.
     - medium
     - Not fixed at first, because stepping the epoch would make the
       replacing decision stale. Fixed since by the frame tag on slips and
       window ends (R8-4). The replaced frame's record count stays free.
     - ``replace_slip`` (R8-4). The tag's reliance on frame spacing is
       listed among the known issues.
   * - R5-6
     - Sixteen restarts while a job waits wrap the 4-bit epoch, so the old
       job comes back as current.
     - low
     - Not fixed. Listed among the known issues.
     - None.
   * - R6-1
     - With a slip that reaches only the window after the next (11 Msps),
       the window in between called the same slip again, so the stream
       moved two samples for one and ``delta`` swung by about 1.1 samples.
     - high
     - A window read before the stream's previous slip took effect calls no
       slip.
     - Window reader unit test (an ignored slip), and the top-level
       ``sfo100`` and ``slip`` with exact windows, and ``slip11`` at
       11 Msps since the slip reach was restated (R7-7).
   * - R6-2
     - A weak stream kept few bits through the fixed 1/16 FFT scaling, so
       a stream 24 dB down missed the carrier bound by a factor of 7.
     - high
     - Each frame's windows are shifted left by ``g`` from the stream's
       level exponent before the FFT. The records do not show it.
     - Window reader unit test and the top-level ``levels``,
       ``level_sweep``, ``random8`` and ``random32``.
   * - R6-3
     - The decided last section-B sample could lie three positions past the
       768 the job buffer holds when the metric peak and the first arrival
       are both at the late edge.
     - medium
     - The snapshot keeps the time and arrival bits of positions 768 to 771
       beside the buffer.
     - Fine-timing unit test (the late edge at both rates).
   * - R6-4
     - A far placement's frame start ``F`` lies up to ``R - E`` samples
       before the job's span, so its input time was not in the job buffer.
     - high
     - The engine reads the history column that holds ``F`` when the job is
       decided, and sets ``lost`` when the sample has been overwritten.
     - Fine-timing unit test (far paths, and a last queued job whose start
       has been overwritten).
   * - R6-5
     - Nothing checked that a snapshot keeps the history entry its job asked
       for, so an entry of another lap or stream would pass unnoticed.
     - high
     - A bound checker keeps a shadow of every history write and compares
       every entry a snapshot keeps. It showed that positions before a
       stream's first sample since reset kept stale time and arrival bits
       (R8-1), and those positions are now checked for zeros.
     - Every top-level test. Two planted faults on copies fire it.
   * - R6-6
     - The reference model derotated a fine-timing job from the absolute
       sample index instead of the span's first sample, so its pseudo-path
       met the samples at another phase and seven FRAME metric fields of
       the SUI-3 target parts differed from the design.
     - medium
     - The model counts the job's phase from the span, and a frame's
       windows count theirs from the section-B window (R7-5).
     - Model self-test (a stream moved by 1,280 samples keeps its metric)
       and ``dv/tb/targets.sh target_sui3 0 1 2``.

   * - R7-1
     - A pilot quotient clamped at the most negative code loses its sign
       when the pilot tracker negates it, so the common phase turned by a
       quarter turn and a wrong slip followed (mobile SUI-3 target part 0,
       stream 1, frame 6: ``frac`` 126 against the model's -28).
     - high
     - The equalizer quotient saturates symmetrically at
       ``+/-(8 - 2^-14)``, and the specification states that clamp, the
       derotator's and the window gain's.
     - Symbol unit test (a window 22 dB above its preamble) and
       ``dv/tb/targets.sh target_mobile 0 0 1``.
   * - R7-2
     - The carrier bound applied to every carrier above the noise, but at
       29 dB SNR a carrier 24 to 30 dB under the frame's mean channel power
       carries the FFT's stated error of a few LSB as 2 to 4% of its ``H``
       (``random32`` stream 15, up to 886 LSB against 256).
     - medium
     - Equalized values are bounded only where ``|H(k)|^2`` is at least
       1/128 of the frame's mean over the used carriers. The model writes
       that power on every SC line.
     - ``random32`` (worst peak 140 LSB) and the model's equalization tests.
   * - R7-3
     - Slips called from an ambiguous ``delta`` (a weak pilot, another
       sign set, or ``delta`` at the slip threshold or the pair angle's
       wrap) moved later windows by 2 to 3 samples against the model, and
       the window time was still compared.
     - medium
     - The model counts the possible slip spread, and a window time is not
       compared once it reaches 2 (``ambiguous = 3``).
     - Model self-tests and ``dv/tb/targets.sh target_sui3 6 6 1``,
       ``target_sui3 9 9 1`` and ``target_mobile 3 3 1``.
   * - R7-4
     - The worst single-frame residual CFO is about 3% of the spacing in
       SUI-3 and mobile SUI-3 at 10 dB, against 2%.
     - medium
     - No fix. Sums at ``d_pk``, a lag-192 sum over section A and a lag-128
       refinement inside the fine-timing job were evaluated on about 10,000
       model frames of each case, by a script that is not kept, and none
       gains more than 0.2%. The worst
       frames lie at 2 to 8 dB effective SNR with the first peak in place,
       and mobile fading alone gives 1.98% with no noise. Only an estimate
       of section A against section B on the known table gains, and that
       is a new datapath.
     - ``dv/tb/targets.sh target_sui3 0 39 4`` and ``target_mobile 0 39 4``.
   * - R7-5
     - The block counts a window's derotation phase from the frame's
       section-B window start, where the specification counts it from the
       sample index. The two differ by a constant phase, which H, Y and
       ``phi`` all share until samples clip, and then other components
       clip (``level_rise``, symbols 20 dB above their preamble).
     - medium
     - The specification and the model count a window's phase from the
       first sample of the frame's section-B window, because the NCO then
       multiplies the CFO by at most 65,536 samples instead of the 32-bit
       sample index.
     - Model self-tests (a frame 20 dB above its preamble, moved by 1,280
       samples, keeps every record) and ``level_rise``, whose SYMBOL
       records agree with the model (worst 20.0 LSB RMS, 97 peak).
   * - R7-6
     - Leaving TRACK clears the sums about 2 samples after a burst's last
       window, while the model assumes 16. A burst louder than its preamble
       leaves its last samples in the cleared sums, and with no power floor
       in SEARCH the block reports a false FRAME about 300 samples later.
     - medium
     - A stream searches again from the search sample ``w + 320 + CP``
       (``w`` the start of the frame's last window), which keeps BACKOFF
       and a delay spread up to the prefix out of the cleared sums. It
       stays in TRACK through the sample before, and switches at once when
       the last window's read ends later. ``random32`` stream 15 run alone
       reported FALSE 1 for the same reason.
     - Scheduler and window reader unit tests, ``level_rise`` and
       ``random32_15`` (``random32`` stream 15 alone in the 1-stream
       build).
   * - R7-7
     - The specification says a slip reaches the window after next at
       11 Msps, but its own rule (the first window whose read has not
       started) gives the next window when windows are read as they
       complete, and the block does that.
     - medium
     - The specification states when a window's read starts and that a
       slip is posted 955 to 1,150 cycles later. A window read as it
       completes passes its slip to the next window, and only windows read
       back to back when the FRAME leaves pass it further (the FCH at
       11 Msps). The model evaluates this from sample arrival cycles and
       gives an alternate window time where the order is open, and the
       scoreboard accepts either.
     - ``slip11`` (passes), ``slip_reach`` and the model self-tests.
   * - R8-1
     - A frame start before the stream's first sample since reset (the far
       reach of 224, the early reach of 48, or a reset that cuts off
       section A) took the time and arrival bits that the history RAM still
       held from before.
     - high
     - The history reports whether a stream has written a whole span since
       reset. Until then the snapshot writes zero samples with zero time
       bits before index 0, a far start there becomes ``lost`` with the
       near placement, and a near start there carries the time of sample 0
       with ``lost``.
     - Fine-timing unit test ``ft_fresh_streams``, the zero check of the
       history read checker in every top-level test, and
       ``first_sample_far``.
   * - R8-2
     - A stale job and a stale decision in the same cycle might lose one of
       the two ``STALE`` counts, and no test reached that cycle.
     - low
     - No change. The held count leaves in the next cycle and never meets
       another stale event.
     - ``formal/ft_stale`` (proof and cover) and the unit test
       ``ft_stale_both``.
   * - R8-3
     - Hierarchical synthesis crashed with signal 11 in ``opt_clean``:
       the second coarse pass extracted the CFO unit's length registers
       as a state machine again while the first copy was still in use.
     - high
     - The second coarse pass runs with ``-nofsm`` (``syn/config.mk``).
     - ``make synth SYN_TOP=fmg_cfo``.
   * - R8-4
     - The frame that a found decision replaces kept the stream's epoch, so
       a slip that its last started window posted late moved the new
       frame's windows by one sample, and that window's end could take the
       stream from TRACK to SEARCH while the new frame was read.
     - medium
     - Slips and window-done events carry the low two bits of the frame
       count. The window reader drops a slip of another frame and the
       scheduler ignores a done event of another frame.
     - Scheduler and window reader unit tests and ``replace_slip``.
   * - R8-5
     - A window of zeros called a slip on every symbol, because the angle
       of a zero pilot sum came out of the CORDIC as a quarter turn where
       the model takes zero.
     - medium
     - An exactly zero sum takes angle 0, and the specification says so.
     - ``replace_slip``.
   * - R8-6
     - The specification did not say whether FRAMES and SYMBOLS count a
       record that a restart discards, and the testbench accepted either.
     - low
     - Both count records as they leave the output buffer, IRQ bit 6 means
       a FRAME was sent, and the testbench checks both counts exactly.
     - Every top-level test and the output buffer unit test.
   * - R8-7
     - The single-port RAM wrapper kept a hold register behind every bank,
       which the history and the FFT's reorder banks never use (about 27%
       of the history's cells).
     - low
     - The hold is a parameter, off in those two users. Without it the
       behavioural model gives X after a cycle with no access, so a user
       that relies on held data fails in simulation.
     - ``formal/history`` (fresh read), the front and FFT unit tests, and a
       random comparison of the wrapper against its earlier version (not
       kept).
   * - R8-8
     - A restart spacing in hardware (design notes, "Restart spacing")
       would keep the 4-bit epoch from wrapping onto a waiting item. Its
       review found three faults. A held enable after a disable misses a
       preamble that starts right after it, and software cannot see when a
       request applies. The merge of requests is defined only for a disable
       followed by an enable. And the life of a FRAME header under output back-pressure
       is not shown to be bounded.
     - medium
     - Not built. The specification limits the rate of epoch steps that
       software may cause, and the known issues list it.
     - None.
   * - R8-9
     - ``fmg_regs`` laid out alone could not repair hold within the flow's
       stock buffer limit, because its 432 count-bus inputs go straight
       into flops and the minimum input delay is under the clock delay.
     - low
     - ``PNR_BUFFER_PERCENT`` raises the repair limit for such a layout.
       In the full design those inputs come from flops.
     - The layout of ``fmg_regs`` at 1 stream, ``make pnr
       PNR_RUN=pnr_regs_s1`` (hold +9.4 ps at WC and +17.5 ps at BC).
   * - R8-10
     - m40 (an OR of two pilot tracker busy terms turned into an AND)
       survived its test. Both terms are covered by other terms in every
       reachable state, so no test can kill it.
     - low
     - Marked equivalent.
     - ``formal/pilot_busy`` (unbounded proof and covers of each term
       alone).
   * - R8-11
     - The model searched again 16 samples after a frame's last window and
       had no rule for a frame start before sample 0, where the
       specification now gives the search sample and the ``lost`` rule.
     - medium
     - The model follows both, and the expected FRAME records carry
       ``lost``, which the scoreboard checks.
     - ``level_rise``, ``first_sample_far`` and the model's unit tests.

Register file counters in RAM
-----------------------------

Moving the per-stream counters from flops into a RAM that is drained one
stream a cycle (design notes, "Register file") was reviewed the same way
before its RTL was written. Its rows are numbered R9.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9-1
     - The first draft kept the old clear rule (the counter becomes zero
       plus the events of the clear's own cycle). The drain only sees the
       pending count, which already holds every event since the stream's
       last drain, so that rule could not be built and the events of the
       cycles before the clear would have been kept.
     - high
     - A clear acts in its drain cycle and discards every event up to and
       including that cycle, exactly what a read in that drain returns.
       Events from the next cycle on count.
     - Register unit test ``counter_drain_edges`` (events in the cycle
       before the drain, in it and after it, for reads and clears of every
       counter) and ``counter_round_positions``, and
       ``formal/regs_counters`` (a clear discards exactly the events up to
       its drain).
   * - R9-2
     - A counter access to a stream at or above ``NUM_STREAMS`` waited for
       a drain slot that never comes, so the APB bus hung.
     - high
     - Such an access is refused in the setup decode like every other
       address of a missing stream, with ``pslverr`` and no wait states.
     - Register unit test ``pslverr`` at 1 and 8 streams (reads and writes
       of a missing stream's counter, zero wait states checked), and the
       checker's bound of 33 wait states.
   * - R9-3
     - In the 1-stream build the stream index of the RAM address and the
       pending select had zero width.
     - low
     - Every stream index is at least one bit wide.
     - ``make lint`` (Verilator and slang at 1 stream) and the register
       unit test at 1 stream.

The review also worked these cases through the design and found them
correct, and the register unit test runs each of them at 1, 8 and 32
streams: five STALE events for one stream in one cycle and every source
of every counter reporting one stream in every cycle for three rounds
(pending counts of 6, 7 and 8 bits at their largest, ``counter_full_rate``),
an event in the drain cycle and in the cycle after it
(``counter_drain_edges``), back-to-back reads of two counters of one
stream (30 wait states for the second) and of different streams
(``counter_back_to_back``), a read set up in its stream's drain cycle (33
wait states, ``counter_round_positions``), a global reset in mid-round with
an access in the first cycle after it (``counter_reset_mid_round``), and
counter wrap (``counter_wrap``).

Lag-serial cross-correlation
----------------------------

The change that replaced the near and far scans' per-lag accumulators with
one pair of adder trees, two lags a cycle, was reviewed the same way before
its RTL was written. The rows below are the faults that review found in the
first draft, each now fixed in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - XC-1
     - The far halves were taken from the sixth tree level before the count
       of negated taps was added back, so every far half magnitude was off
       by that count and ``l_far`` could move.
     - high
     - The negated taps enter inverted, and their count is kept for each
       64-tap half and component and added to that half at the sixth
       level, so halves and sums are exact.
     - Fine-timing unit test, every far case against the model
       (``ft_far_paths``, ``ft_far_paths_3``, ``ft_far_worst_throughput``,
       ``ft_far_aligned_11``, ``ft_far_aligned_8`` and both early-reach
       sweeps).
   * - XC-2
     - The near compares, the maximum and the neighbour reads covered the
       whole 64-entry store, so a job with a small ``E`` could take ``C``,
       ``l_pk`` or ``l_fa`` from entries left by an earlier job, or from
       zero entries.
     - high
     - A valid mask made from ``E`` at the job start. Only entries of lags
       ``-E`` to 15 enter the range, the maximum and the compares, and a
       neighbour outside them reads as zero.
     - ``ft_early_sweep_0_31`` and ``ft_early_sweep_17_48`` (every ``E``
       from 0 to 48, jobs of different ``E`` back to back), the
       ``ft_decisions`` cases, and the checker's ``a_near_mask_from_early``
       and ``a_near_lags_valid``.
   * - XC-3
     - The far hit flag, the far result and the one-lag delay line were not
       cleared per job, and the ``l + 1`` neighbour of ``l = -E-1`` was
       taken from whatever the delay line held.
     - high
     - All three are cleared at the job start, and the ``l + 1``
       neighbour of ``-E-1`` is zero.
     - ``ft_far_paths`` and ``ft_far_paths_3`` (far jobs followed by jobs
       with no far path, the scan off or a path beyond the reach) and the
       sweeps, whose first paths lie 12 to 20 lags past ``-E``.
   * - XC-4
     - The far hit did not require ``C > 0``, so with ``C = 0`` every far
       lag would hit, because every half reaches ``C >> 1 = 0``.
     - medium
     - The hit is gated by ``C > 0``, and the unit stops issuing far pairs
       once it knows ``C = 0``.
     - The checker's ``a_no_far_hit_at_zero`` in every run. No test case
       reaches ``C = 0`` with a found metric peak.
   * - XC-5
     - An odd ``E`` or ``R`` broke the pairing of lags: the last near pair
       could hold the first far lag, and the last far pair a lag beyond
       ``-R``.
     - medium
     - The first far lag ``-E-1`` of a near pair is kept in a one-lag
       register and judged ahead of the far pairs, and a slot beyond
       ``-R`` is masked. Both cases depend on the word alignment of lag 14
       as well as on ``E`` and ``R``.
     - The sweeps and the far cases, which meet both cases (the testbench
       prints how many jobs of each it ran).
   * - XC-6
     - A window of 130 samples could not hold the first load, whose first
       lag pair can need all 132 samples of 33 words, and the first tree
       stage held three adds.
     - medium
     - A 132-sample window loaded from the word of the first pair's earlier
       lag, and staging registers for the entering word, so a tree stage
       holds two adds.
     - Every unit case, at all four alignments of lag 14.
   * - XC-7
     - The cycle table left out the pipeline latencies, and the margin left
       in ``DECISION_LATENCY`` was small.
     - medium
     - The stall is counted from the last near issue, and the far pairs
       restart while the near magnitudes are still formed. The job budget
       is 310 cycles, ``DECISION_LATENCY`` stays 26,400.
     - The sweeps at ``R = 224`` and the largest other settings, and every
       unit case, fail any job whose search takes more than 310 cycles.
       The checker's ``a_cycles_in_budget`` bounds the unit at 175.
   * - XC-8
     - With two lags a cycle, the neighbours of a far hit were ambiguous
       when hits fell on adjacent lags in one pair or in consecutive pairs.
     - low
     - The later lag in scan order (the earlier in time) takes every field,
       its pending ``l - 1`` neighbour included.
     - Far cases against the model, whose far paths hit on runs of
       adjacent lags (fraction within 2 LSB).
   * - XC-9
     - The far-start limit under aligned load moves by about one job with
       the longer job.
     - low
     - The specification's sentence is updated from a measurement.
     - ``ft_far_aligned_11`` and ``ft_far_aligned_8``.
   * - R9-1
     - A stream decided again while its FRAME waited for release (preamble
       B 2 to 20 samples after A's search sample, SYMBOLS 0, 1/32 prefix,
       11 Msps) lost A's FRAME, because the output buffer held one header a
       stream. Under a stalled sink, A's departure released B's symbol
       windows, so B's SYMBOL records left about 15,000 cycles ahead of B's
       FRAME.
     - high
     - A head slot and three queued headers a stream, held FRAMEs in the
       order they became due, a fifth FRAME replaces the newest and counts
       in ``DROPPED``, and the departure event names the frame count that
       the window reader matches.
     - Top-level ``queue_single``, ``queue_single32``, ``queue_narrow``,
       ``queue_eight``, ``queue_stall``, ``queue_stall_long``,
       ``queue_stall_near``, ``queue_drop`` and ``queue_drop_two``, which
       failed before the fix. The output buffer and window reader unit
       tests, ``a_symbol_after_own_frame`` and the ``out_buf:frames``
       proof.
   * - R9-2
     - A header arriving in the cycle its stream's head leaves, or while
       the refill of that slot is in flight, had no defined place. It could
       stay in the RAM behind an empty slot or collide with the refill.
     - high
     - The slot counts as full while its refill is in flight. An arriving
       header goes straight into the slot only when the slot is free or
       leaving and nothing of its stream is queued or in flight.
     - The output buffer unit test, the checker's per-stream model of
       waiting FRAMEs in every test and the ``out_buf:frames`` proof.
   * - R9-3
     - A header load for one stream and a stale scan drop for another in
       the same cycle would need two reads of the queue RAM.
     - medium
     - The RAM read is issued in the leaving cycle, and a scan drop waits
       in any cycle in which a head is loaded.
     - ``a_one_queue_read`` and ``a_queue_read_write_apart`` in every test,
       and the ``out_buf`` proofs.
   * - R9-4
     - A FRAME whose stream still has a record in the buffer cannot leave,
       so held FRAMEs could not keep the order in which they became due.
     - medium
     - The specification says that such a FRAME is passed over by due
       FRAMEs of other streams until the record has left.
     - The scoreboard's order check of held FRAMEs in every test, and the
       ``out_buf:frames`` proof (a FRAME after its stream's earlier
       records).
   * - R9-5
     - A late FRAME, and a queued FRAME promoted after a stall, were made
       due at once, so a FRAME decided 3 cycles before its release cycle
       left before it.
     - medium
     - A FRAME is due only from its release cycle, and the engine's
       ``late`` flag no longer makes it due.
     - ``a_frame_not_early`` in every test, the output buffer unit test's
       late case, the top-level ``late`` and the ``out_buf:frames`` proof.
   * - R9-6
     - The specification and the design notes gave due cycles one to two
       cycles apart, so the order of a late FRAME and a normal one under a
       stall could not be predicted.
     - medium
     - One definition of when a FRAME becomes due, in its release cycle or
       two cycles after a late decision or after the FRAME ahead of it was
       first shown.
     - The output buffer unit test's stalled-sink case and the
       scoreboard's order check.
   * - R9-7
     - After a stall of 2^19 cycles a queued FRAME's release compare wraps,
       so it could wait up to 2^20 cycles and block its stream.
     - low
     - A FRAME is due unless its release cycle lies 1 to 26,400 cycles
       ahead, so only a wait over 2^20 - 26,400 cycles is misjudged, by at
       most 26,400.
     - Not covered by a test (a stall of over a million cycles). The limit
       is stated in the specification.
   * - R9-8
     - The 16-bit frame count in the departure event repeats after 65,536
       decisions of one stream during one FRAME's wait (a stall of about
       1.4 s).
     - low
     - The limit is stated in the specification.
     - Not covered by a test.
   * - R9-9
     - The text's own figures were off. Its bound of three waiting FRAMEs
       compared 843 samples with 845, a FRAME leaves 683 samples after
       ``e`` at 11 Msps and not 687, and with a far placement two releases
       of one stream can be far closer than the stated 9,000 cycles.
     - low
     - The bound counts the jobs and the sample ``e`` before the posting
       sample, the figures are corrected, and the 9,000-cycle claim is
       gone.
     - ``queue_single`` (two FRAMEs waiting with ``tready`` high) and the
       model self-test that each of its decisions comes before the previous
       FRAME's release.
   * - R10-1
     - A replaced frame's window ends on the sample that posts the new
       frame's job at 0.5 Msps. Its record reaches the output buffer about
       1,000 cycles after the new FRAME is first shown and is discarded, but
       the model counted it as required because its window had started.
     - high
     - The model also marks a record optional when its header may reach the
       output buffer in or after the cycle before the new FRAME can first be
       shown, and the specification states the rule under Accuracy against
       the model. The scoreboard checks every SYMBOL record's frame count
       against the FRAME ahead of it.
     - Top-level ``replace_order`` and ``replace_order32``, in which the
       scoreboard fails a SYMBOL record whose frame count differs from the
       FRAME ahead of it, and the model self-test
       ``test_started_window_behind_a_late_frame_is_optional``.
   * - R10-2
     - A record of a replaced frame that is also of an old epoch, or that
       would not fit behind a stalled sink, had no stated outcome or counter.
     - medium
     - The buffer decides in a stated order: old epoch (``STALE``), behind a
       later frame's FRAME (no count), no room (``DROPPED``).
     - The output buffer unit test's stale and replaced case and its
       replaced case behind a full buffer, and the ``out_buf`` proofs.
   * - R10-3
     - A record that arrives in the cycle before a FRAME of its stream is
       loaded is kept, so the FRAME must wait for it from the next cycle,
       and the text did not say when a new record starts to hold a FRAME
       back.
     - medium
     - A record kept at its header in cycle ``t`` holds back every FRAME of
       its stream not shown by cycle ``t + 1``.
     - The output buffer unit test's case with the header one cycle before
       the FRAME's load, and the checker's ``a_record_kept``.
   * - R10-4
     - The per-stream text said a record is discarded when it arrives after
       the new FRAME was shown, which misses a header that arrives in the
       cycle before.
     - low
     - The text gives the same cycle as Output records.
     - Text only.
   * - R10-5
     - The text said such a record can only come from a window started when
       the later frame was decided, but windows are dropped when the
       decision reaches the window reader.
     - low
     - The text names the decision's arrival at the window reader.
     - Text only.
   * - R10-6
     - The design notes did not say that a discarded record's data beats
       are dropped with it and that it puts nothing on the count bus.
     - low
     - The design notes say both.
     - The checker's ``a_behind_data_dropped`` and ``a_behind_not_counted``.
