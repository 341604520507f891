Design notes
============

These notes explain how Flamingo-OFDMRX is built, unit by unit, for a
designer who has to change it. What the ports and registers show is in
``interface.rst``, and this file does not repeat it.

The slot round
--------------

Everything per sample runs in one shared slot pipeline. The free-running
cycle counter picks the slot (cycle modulo 32), and slot ``s`` pops one
sample of stream ``s`` from its input FIFO. A stream's next slot comes 32
cycles later, so the pipeline may be up to 31 cycles deep without any
forwarding, and no stage ever holds two samples of one stream. With ``c0``
the slot cycle the pipeline runs as below.

=========== ==============================================================
Cycle       Step
=========== ==============================================================
c0          pop the stream's FIFO, read its context
c0 + 1      sample out of the FIFO
c0 + 2      history read of column ``n mod 64`` (column A)
c0 + 3      history read of column ``(n - CP) mod 64`` (column B)
c0 + 6      correlator input, history write-back of column A
c0 + 22     correlator result
c0 + 23     context write-back (state, working configuration, captures)
c0 + 24     job posted to the CFO queue, counter events
=========== ==============================================================

Column A gives the lag taps ``r(n-64)`` and ``r(n-128)`` and is written
back with ``r(n)`` shifted in as its newest entry. Column B gives the
leaving taps ``r(n-128-CP)``, ``r(n-192-CP)`` and ``r(n-256-CP)``. At a 1/4
prefix the two are the same column. Taps older than the stream's
correlator start are replaced by zero, which the scheduler works out from a
saturating count of samples since the stream entered search rather than
from six index compares.

Restarts, disables, decisions and "frame done" events can arrive in any
cycle. Each is held in a one-entry slot per stream and applied when the
stream's own slot comes round, so every context field has exactly one
writer.

History
-------

Each stream keeps 1,024 samples as 64 columns of 16 entries. An entry holds
the sample at ``SAMPLE_W`` bits a component, the low 20 bits of its input
time and the low 20 bits of its arrival cycle. The eight banks (stream
modulo 8) are single-port RAMs of 256 words. The slot pipeline uses a bank
in three cycles of every eight (read A, read B, write four cycles after
read A). The window reader and the fine-timing snapshot get the other five
cycles, both in one cycle when they target different banks and alternately
when they collide. A read response also returns the stream's written count
and latest full time as they stood in the read cycle, which is all a
reader needs to locate its samples and rebuild their times. Entry ``j`` of
column ``c`` holds index ``N - 1 - ((N - 1 - c) mod 64) - 64 j``.

Correlator and CFO
------------------

The correlator keeps each stream's four sums and its best lag-128 position
in a 32-entry store, read when the sample enters and written back 16 cycles
later. The 40-bit accumulations are split over two stages. Normalization
uses a pipelined leading-one detector, and all metric compares are 18 x 18
multiplies of mantissas.

The CFO unit holds a queue with room for a job of every stream, because
streams in adjacent slots can post in adjacent cycles. It launches one job
a round through a shared 18-iteration CORDIC and adds the lag-64 unwrapping.
The NCO lane is stateless: it multiplies the increment by the sample's
offset, looks up a quarter-wave table of 1,024 entries and rotates the
sample, in six cycles.

Fine timing
-----------

Jobs wait in a 32-entry RAM queue and are served in order. The snapshot
reads the stream's 64 columns through the history's free cycles and keeps
the entries inside the job's span. Four NCO lanes derotate four samples a
cycle into one of two job buffers, so the next job's snapshot overlaps this
job's search. Each buffer holds the clean samples, the samples with the
pseudo-path added, and the time and arrival bits.

The metric builds its first sums four terms a cycle and then slides one
position a cycle, comparing peaks by 18-bit mantissas. The
cross-correlation accumulates every lag at once, two taps a cycle, and a
scan then finds the first arrival. The fraction and the metric level are
found by bit-serial compares, so no divider is needed. A job takes about
250 cycles, and 272 at the largest search and reach.

FFT
---

The window reader reads columns in order, so the four samples ``x(i)``,
``x(i+64)``, ``x(i+128)``, ``x(i+192)`` arrive on consecutive cycles. On the
way out of its buffer each sample passes one shifter stage, which applies
the stream's window gain, and then the NCO lane. We shift ahead of the
derotator rather than after it so that the lane's rounding stays at the
same small fraction of the signal for every level. The gain is held per
stream from the decision and goes with the window into its bank, so two
windows of different streams can follow each other through the lane. The
first two delay-feedback butterflies (delays 2 and 1) form the radix-4
stage over each column. After the 256-point twiddles, delay-feedback stages
with delays 128 down to 4 compute the four interleaved 64-point transforms.
A ping-pong buffer of two 256-word banks puts the bins in natural order. An
inverse window is done by conjugating the input and the output. The latency
from a window's first sample to its first bin is 542 cycles, the same for
every window, and windows follow each other with no gap.

Channel estimator, equalizer and output
---------------------------------------

The channel estimator keeps the estimate at 32-bit components with 27
fraction bits, because deep fades of a weak stream lost up to 300 LSB with
fewer. It stores for each carrier an 18-bit complex inverse with its own
5-bit shift and the reliability.

Bins arrive in natural order, so H(+1) cannot be formed when bin 1 passes,
because H(-2) comes 253 bins later. The estimator skips bin 1, keeps
``H(+2) + 2`` and ``3 H(+2) + 2`` in registers (the 2 rounds the quarter),
forms H(-1) in the slot of bin 255 and writes H(+1) in the next cycle. That
cycle is always free, because it holds either nothing or bin 0 of the next
window, which is never written.

Symbols are buffered so that the pilots can be read first. The SYMBOL
header leaves 106 cycles after the window's last bin and the last data beat
305 cycles after it, one data beat every other cycle. A slip is posted 79 cycles after the last bin and carries the
symbol index of its window. The window reader remembers, per stream, the
index of the first window it launched after taking a slip, and ignores a
slip from any earlier window. When the slip reaches only the window after
the next one, the window in between would otherwise call the same slip a
second time. The reader also counts ``SLIPS``, so that an ignored slip is
never counted.

The output buffer keeps SYMBOL records in a 512-beat RAM FIFO and pending
FRAME headers in one slot per stream. An age matrix orders headers that
become due together. A header waits while any earlier record of its own
stream is still in the buffer or on the bus, which never delays it while
``tready`` stays high.

Resets
------

``rst_n`` is synchronized by two flops and resets every control flop. RAMs
are not cleared: the history is masked by sample counts, the correlator
store is cleared by the first sample of a stream, and every other RAM is
written before it is read.
