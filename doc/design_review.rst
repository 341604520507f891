Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it and reported only faults they
could show. A second reading of the plan added the cases marked R2, and the
first target run added R3. Each row gives the failing case, its severity,
the fix now in the specification, and the test or run that covers it. A row whose cover is not yet in place says
so, and the README lists it among the known issues.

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
       four-sample job datapath, at most 300 cycles a job.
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
       reader and output buffer unit tests. A restart in every state under
       traffic is not yet in place (see the coverage shortfalls).
   * - 5
     - FRAME headers had nowhere to wait when the sink stalls, so one was
       lost or changed under ``tvalid``.
     - high
     - One pending FRAME per stream, released at the next beat boundary
       after its release cycle. Stalled FRAMEs are counted apart.
     - Output buffer unit test (random ``tready``, FRAMEs due in
       consecutive cycles), the ``out_buf`` proofs, and the top-level
       ``random_ready`` and ``long_stalls``.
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
     - Fine-timing unit test (reach limit) and the top-level ``echo``
       (SUI-6 stronger echo), which fails on a false-detection count and is
       listed among the known issues.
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
     - Top-level ``levels`` (levels spread over 24 dB). The starts match
       the model, and the weakest stream misses the carrier bound, which is
       listed among the known issues.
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
     - The specification now states the result (the rule inside the window)
       and reserves ``far`` for a scan of the far lags.
     - Not yet built. Listed among the known issues.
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
