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

The "frame done" event also carries the low 16 bits of the frame's search
sample. The window reader adds ``256 + CP + 64`` to the last window's start
when it launches that window, and since the buffer fills one window at a
time, one register is enough to hold the value until the fill ends. The
scheduler keeps the event pending, slot after slot, until the stream's next
sample is the search sample, and then switches to SEARCH with the usual
clear. The event can never be more than ``64 + CP`` samples early, because
the window is read only after its last sample is in. So we treat a
difference of 1 to 255 as early and anything else as late, and a late
event is taken in the slot it is seen. The bound checker asserts the
128-sample lead on every event.

TRACK shares the SEARCH branch of the state machine. The context keeps a
``tracking`` bit and the tracked frame's ``R128`` at its first peak, and the
correlator returns the current ``R128`` with every result, so the power
condition for a plateau in TRACK is one 44-bit compare in the stage before
the update. The bit is cleared by the frame's "frame done" event in any
state, which is how a false decision knows whether to go back to TRACK.
The correlator takes a new first peak in TRACK as it does in SEARCH.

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

Every read is taken into its reader's response register in the next cycle,
so the banks are built without the RAM wrapper's read hold (``HOLD_READ``
off). The hold would cost a 1,152-bit word of flops and its mux per bank at
16-bit samples, a quarter of the unit's cells. The formal harness checks
that each response register loads only in the cycle after a read of the
bank it selects. Note that the behavioural model without the hold returns
unknown data after a cycle with no access, as the macros do, so a reader
that relied on held data would fail in simulation as well.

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
sample, in six cycles. The cosine of entry ``i`` is entry ``1023 - i``, and
exactly one of the two lies in the lower half, so a lane reads each 512-entry
half once and swaps the answers when ``i`` is in the upper half. This saves
about 40% of the table logic and leaves every output bit as it was.

We looked at what limits the residual offset on the model's own target
frames (about 10,000 each of SUI-3 and mobile SUI-3 at 10 dB). The first
peak lies close to the true end of section A (from -1 to +8 samples for
98% of frames), and the same rule with its sums at ``d_pk - 256 - CP`` and
``d_pk`` gives a worst frame of 3.02% and 3.05% of a spacing against 3.04%
and 3.05% today. A lag-192 sum over section A gets a best linear weight of
only 0.02 to 0.05, and a lag-128 refinement on the derotated samples at
``d_pk`` is no better, so the block forms neither. The worst frames lie at
2 to 8 dB effective SNR, where the error is noise. In the mobile case the
fading alone moves a frame's apparent offset by up to 2% of a spacing with
no noise at all.

Fine timing
-----------

Jobs wait in a 32-entry RAM queue and are served in order. The snapshot
reads the stream's 64 columns through the history's free cycles and keeps
the entries inside the job's span. Four NCO lanes derotate four samples a
cycle into one of two job buffers, so the next job's snapshot overlaps this
job's search. Each buffer holds the clean samples, the samples with the
pseudo-path added, and the time and arrival bits.

The metric builds its first sums four terms a cycle and then slides one
position a cycle, comparing peaks by 18-bit mantissas. The fraction and the
metric level are found by bit-serial compares, so no divider is needed.

Cross-correlation
~~~~~~~~~~~~~~~~~

The cross-correlation (``fmg_ft_xcorr``) computes the near lags ``-E`` to
15 and the far lags ``-R`` to ``-E-1`` with one pair of adder trees, two
whole lags a cycle, latest lag first. It starts in the cycle the metric
finishes and loads 33 words (132 samples) into its window from both read
ports of the clean copy in 17 cycles. The window keeps each sample as the
sum and the difference of its components, so a sign tap only selects and
inverts. Tree A adds the 128 taps over window positions 1 to 128 and tree B
over positions 0 to 127, so one cycle gives lag ``l`` and lag ``l - 1``.
The window then slides back two samples, and a word from the first read
port enters every other pair through a two-word staging register.

A negated tap enters its tree inverted, and the count of inverted taps is
added back after the sixth level, kept apart for each 64-tap half and
component. The two halves of every lag, which the far rule needs, and their
sum are then exact. The trees are registered every two levels (four
stages), so a stage holds two adds of at most 25 bits. The window is loaded
from the word that holds the earlier lag of the first pair, so the first
pair is lags 15 and 14 only when lag 14 starts a word. Otherwise it starts
one to three lags higher and the lags above 15 are dropped. For example,
when lag 14 starts on lane 2 of a word, the first pair is lags 17 and 16,
and both are dropped.

Near sums go into a 64-entry store by lag as they leave the trees, and
their one's-complement magnitudes are ORed into the range that sets the
shared shift. After the last near pair the trees hold. Sixteen squarers
(eight of 18 bits, which the far halves share, and eight of 16 bits) then
give the near magnitudes eight lags a cycle, from the first group of eight
that holds a valid lag (two groups at ``E = 0``, eight at ``E = 48``). The
running maximum takes a group's two four-lag maxima and ``C`` in one stage
of parallel compares, so ``C`` is known five cycles after the last group.
The stored magnitudes are then scanned eight lags a cycle from the same
group on, each compared with ``C`` and with ``C >> ARRIVAL_SHIFT``, until
the earliest lag reaching each is found. The six neighbour magnitudes follow
through one read port, so ``l_pk``, ``l_fa`` and their parabolas are ready
at most 14 cycles after ``C``, long before the far pairs end. A valid mask
made from ``E`` at the job start keeps every entry outside ``-E`` to 15 (an
earlier job's, of any stream) out of the range, the maximum, the compares
and the neighbours.

The trees resume on the far pairs ``2 + G`` cycles after the last near pair
was issued (``G`` the near groups), so that their squares follow the last
near squares and their first compare finds ``C`` in place. When the last
near pair holds ``-E-1`` in its second slot, that lag's halves wait in a
one-lag register and go through the squarers in the cycle before the first
far pair, which costs one more cycle. Each far half is doubled, shifted by
the near shift and saturated to 18 bits, and eight squarers give the two
half magnitudes of both lags of a pair. A lag is a hit when ``C > 0`` and
both halves reach ``C >> 1``. Because lags come latest first, the last hit
is the earliest far arrival, and each hit simply overwrites the far result:
the lag, its magnitude, the magnitude at ``l + 1`` (the pair's other lag, a
one-lag delay line, or zero at ``-E-1``) and the magnitude at ``l - 1``
(the pair's other lag or the next pair's first, zero at ``-R``). When hits
meet in one pair or in consecutive pairs, the later one in scan order takes
every field. When the last far pair's second lag lies beyond ``-R`` it is
masked. The result, the hit flag and the delay line are cleared at the job
start. With the far scan off (``R <= E``) the unit stops after the near
part, and when ``C = 0`` it stops issuing far pairs as soon as ``C`` is
known.

At the largest settings (``S = 32``, ``E = 48``, ``R = 224``, 1/4 prefix)
a job takes 155 to 158 cycles, from its start cycle to the cycle its results
are ready, depending on the alignment of lag 14. The fine-timing unit test
measures 158 at most.

======================================== =========
Step                                     Cycles
======================================== =========
window load, from the start cycle        18
near pairs, from lag 15 to 18 down       32 to 34
trees held after the last near pair      9 or 10
far pairs, lags ``-E-1`` to ``-R``       88
trees, squares and far result            8
======================================== =========

The unit is 168,189 generic cells and 15,628 flops
(``syn/area.sh fmg_ft_xcorr build/area/fmg_ft_xcorr``). The window and
trees (``fmg_ft_xcorr_tree``) take 94,849 of them, and the stores,
squarers, near search and far result (``fmg_ft_xcorr_search``) 72,585. The
two scans it replaced took 812,817 (138,212 near and 674,605 far), and the
whole engine is now 401,886 cells and 36,290 flops
(``syn/area.sh fmg_fine_timing build/area/fmg_fine_timing``). The unit is
still above its area budget of 120,000 (``make area``). The tree adders
(about 60,000) and the sixteen squarers (about 30,000) are most of it.

A far placement needs the input time of sample ``F``, which lies before the
span. The engine reads the one history column that holds ``F`` through the
snapshot's request port, and holds the snapshot's next request back for
the two or three cycles it takes. The response's written count tells
whether ``F`` is still there (``written - 1 - F < 1024``), which gives the
``lost`` case. The last section-B sample ``e`` of a near placement can lie
up to three positions past the 768 the buffer holds, when the metric peak
is at the late edge and ``l_fa`` is late too (at ``S = 32``, ``E = 48`` and
a 1/4 prefix). The snapshot therefore walks a thirteenth entry in the first
four columns and keeps the time and arrival bits of positions 768 to 771
in registers beside the buffer.

After a reset the history RAM still holds old samples, and a span close to
a stream's first sample reads them. The history therefore reports, with
every response, whether the stream has written 1,024 samples since reset
(``filled``). Until it has, an index with its top bit set lies before
sample 0. The snapshot counts, for each column, how many of its leading
entries are such positions and writes them as zeros, time and arrival bits
included. The engine then tests ``F`` the same way: a far ``F`` counts as
lost whatever the history answers, and a near ``F`` takes its time
and arrival bits from sample 0, which lies inside the span. We keep the flag
sticky, so that the index wrap after 2^32 samples does not bring the test
back.

Budget
~~~~~~

The jobs of all 32 streams can be posted within one round, so the budget is
set by 32 queued jobs at the largest settings (``S = 32``, ``E = 48``,
``R = 224``, 1/4 prefix).

=============================================== ================================
Item                                            Budget
=============================================== ================================
cycles a job                                    at most 310 (metric about 130,
                                                cross-correlation about 158,
                                                the far read and the hand-over
                                                about 20)
job buffers                                     two, unchanged
cross-correlation storage                       a 132-sample window, 64 near
                                                sums and 64 near magnitudes
oldest sample a snapshot needs, at posting      ``2 S + E + 527 + 2 CP`` = 767
                                                samples old
oldest far sample ``F``, at posting             ``2 S + 527 + 2 CP + R`` = 943
``DECISION_LATENCY``                            26,400 cycles
=============================================== ================================

History retention is counted from the posting sample. The 32nd job's
snapshot starts at most 96 + 210 + 30 x 310 = 9,606 cycles after it, which
is 249 samples at 11 Msps (38.64 cycles a sample). Its oldest sample is then
767 + 249 = 1,016 samples old, 8 inside the 1,024 kept. That sample is the
earliest near frame start ``F`` (``d_pk = d^ - S`` and ``l_fa = -E``). The
near ``F`` has to be read during the snapshot, so the span must keep the
``E`` samples ahead of the metric's own earliest sample, and the margin
grows only with a faster job: at the 304 cycles a job measured at the
largest settings it is 13 samples.

The far ``F`` is read at the end of the job's search, so it stays in the
history while ``943 - (R - |l_far|) + w <= 1,023`` with ``w`` the job's wait
in samples. At 11 Msps and a 1/4 prefix a far path at 220 samples is timed
for the first 15 of 32 aligned jobs, and at 8 Msps (53.125 cycles a
sample) a far path at 160 samples for the first 30, with the metric peak at
the end of section B (fine-timing unit tests ``ft_far_aligned_11`` and
``ft_far_aligned_8``). A peak at the early edge of the search puts ``F`` up
to 32 samples further back, about four jobs at 11 Msps. The 64 samples
fewer of a 1/8 prefix add about eight jobs at 11 Msps and time all 32 at
8 Msps (not run). A single stream, or streams that
are not aligned, never meet the limit. Beyond it the FRAME carries
``lost`` rather than a wrong time. Keeping the time bits of the entries the
history overwrites (a time-only ring of 256 entries a stream) would remove
the limit, and is left for a later change.

A floating-point walk of the rules gave these figures. With a single 64-tap
window and the ARRIVAL_SHIFT level, sidelobes set ``far`` in
35 of 92 single-path frames at a 1/8 prefix and in up to 120 of 200 SUI-3
frames at 10 dB. With both halves and the fixed level ``C / 2`` no frame of
SUI-3 at 8 or 11 Msps (100 a prefix) set ``far``, nor any AWGN frame (60 a
prefix, walked at the looser level ``C / 4``). In SUI-6 at 10 dB it was set
in 0 to 3 of about 95 frames a case, some of them on a sidelobe ahead of
the first path.

The decision latency adds to the old terms the far reach, because the far
``e`` can be ``R`` samples earlier than the search window. The worst is
``2 S + R + 16 = 304`` samples at 8 Msps, 16,150 cycles, then 96 for the
slot pipeline and the CFO unit, 210 for the first job's snapshot (no
search overlaps it), 32 x 310 = 9,920 for the jobs and 16 for the
hand-over, 26,392 in all. ``DECISION_LATENCY`` is 26,400 (PARAMS[31:16] =
1,650), which leaves 8 cycles. The fine-timing unit tests measure at most
304 cycles a job on average at the largest settings, and no job's search
took more than 308.

Each metric lane forms a complex product with three multiplies. For
``x = a + jb`` and its lag ``y = c + jd`` we register the pre-sums ``a + b``,
``c + d`` and ``c - d`` with the samples, and the products
``k1 = c (a + b)``, ``k2 = a (c + d)`` and ``k3 = b (c - d)`` give
``Re(x y*) = k1 - k3`` and ``Im(x y*) = k1 - k2`` exactly. With the two
squares for the energy, a lane takes ten multiplies instead of twelve.

The metric's adder tree and running sums are 40 and 44 bits wide, so every
add is cut at bit 22. A stage adds the low halves of its own level and the
high halves of the level before, with their carry, which leaves the tree's
high halves one stage behind. They meet the accumulator's low add, and the
latency is that of an unsplit tree. The metric's buffer read addresses come
straight from flops, because each address bit drives sixteen buffer macros.
We compute them from the next state, a cycle early, so every read still
takes place in the cycle of the state that asks for it. The words of the two
copies differ by a multiple of 32, so their five low bits are always equal.
Synthesis can merge those flops and drive both copies' macros from one
inverter, so the address flops carry a keep attribute.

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
A ping-pong buffer of two 256-word banks puts the bins in natural order.
Each bin is taken into the output register in the cycle after its read, so
these banks are built without the read hold too, and the output value is
undefined while ``out_valid`` is low. An inverse window is done by
conjugating the input and the output. The latency from a window's first
sample to its first bin is 542 cycles, the same for every window, and
windows follow each other with no gap.

The unit test measures an error of 1.4 LSB RMS per component on OFDM-like
windows of RMS 0.3 and a peak of 7.3 LSB over all of its windows, against
the 4 and 16 LSB of the specification.

Channel estimator, equalizer and output
---------------------------------------

The channel estimator keeps the estimate at 32-bit components with 27
fraction bits, because deep fades of a weak stream lost up to 300 LSB with
fewer. It stores for each carrier an 18-bit complex inverse with its own
5-bit shift and the reliability.

A faded carrier is only as good as its bin, and no width in the estimator
changes that. After the window gain the RMS of ``|H|`` over a frame is 1,300
to 3,100 LSB in the ``random32`` and ``level_sweep`` cases. A carrier 30 dB
under it has an ``|H|`` of 40 to 100 LSB, so an FFT error of 2 LSB in its
section-B bin is 2 to 5% of it, and at high SNR its reliability can still be
above 1. For example, stream 15 of ``random32`` (29 dB SNR, SUI-3) has a
carrier at -100 with an ``|H|`` of 52 LSB and a reliability of 1.75. Its
stored inverse is 3.6% off the exact one, which moves its equalized value
(magnitude 2.6) by 886 LSB. The stored inverses of the other carriers follow
their bins to within the bins' own error.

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

A found decision replaces the stream's frame without a new epoch, so the
epoch alone cannot tell a slip or a "frame done" event of the replaced frame
from one of the new frame. Both therefore carry a frame tag, the two low
bits of the frame count that every window already has in its FFT tag. The
reader takes a slip only when its tag equals the low bits of the stream's
current frame count, and never in the cycle in which a decision for the
same stream arrives. The scheduler keeps the tag of the frame it tracks,
set when it applies the found decision. A "frame done" event with any other
tag is dropped at the stream's next slot, even while it waits for its
search sample, so the old frame's search sample never ends the new frame.
An event of the old frame that falls due before the new frame is found
still ends the old one, as it would without a replacement. Two bits are
plenty. Two found decisions of a stream lie at least a plateau, a WAIT_B
and a job apart (280 samples, about 9,000 cycles at 11 Msps). A slip
follows its window's launch by at most about 3,000 cycles, and a
"frame done" event waits at most ``SEARCH_GUARD + 64`` = 128 samples for its
search sample, so a tag cannot come round again while an event of an older
frame is still pending.

The output buffer keeps SYMBOL records in a 512-beat RAM FIFO and pending
FRAME headers in one slot per stream. An age matrix orders headers that
become due together. A header waits while any earlier record of its own
stream is still in the buffer or on the bus, which never delays it while
``tready`` stays high.

Register file
-------------

The 13 counters of every stream are flops, 13,312 of them at 32 streams.
We kept them out of RAM for three reasons. STALE takes events from five
units and FALSE from two, so those groups can need several updates in one
cycle. APB reads take no wait states and see an event one cycle after it
happens, so a RAM would need a read port for APB beside the one its
read-modify-write uses. And one counter group is 1,024 bits, below the
4,097 bits at which the RAM wrappers use a macro, so it would be built
from flops anyway unless groups shared a word, and then events of
different streams in one cycle would collide again.

Restart spacing
---------------

An item that is checked against its stream's epoch only when it is taken
(a queued job, a decision on its way to the stream, a FRAME header waiting
for its release) must not meet the same 4-bit epoch value again after 16
restarts. The longest such wait is a FRAME header, at most
``DECISION_LATENCY`` = 26,400 cycles from its job's posting to its release.
Window lists, pending FRAME headers in the output buffer and windows in the
reader's banks are compared with the epoch every cycle or every scan round
(32 cycles), so they are dropped long before a wrap.

We make the wrap impossible by spacing a stream's epoch steps. A restart,
a disable or an enable is applied in the stream's slot only when at least
64 rounds (2,048 cycles) have passed since the stream's previous epoch step.
Requests written in the meantime are merged into the one held request, and
a disable followed by an enable within the hold leaves one restart. Fifteen
steps then take at least 15 x 2,048 = 30,720 cycles, more than the 26,400
cycles an item can wait, so an item never sees its own epoch value come
round. Each stream needs a 6-bit round counter, loaded with 63 when its
epoch steps and counted down in its own slot, 192 flops at 32 streams.

The cost is restart latency. A first restart is still applied within one
round, but a second one within 2,048 cycles of it waits for the hold to end.
A disable that is held keeps the stream in its state, while the ingress
drops its beats at once (counted in ``DISABLED``), so nothing reaches the
stream in the meantime. The alternative, an epoch wide enough to outlast
26,400 cycles at one step a round (10 bits), would widen every job, token,
record and the FRAME header's 4-bit field, which software sees.

This rule is not in the RTL. Its review found that a held enable after a
disable would miss a preamble that starts right after it, with no way for
software to see when a request applies, that only one order of merged
requests is defined, and that a FRAME header's life under output
back-pressure must be bounded first. (It also asked whether a round is 32
cycles in the smaller builds. It is, because every build keeps the 32-slot
round.) Until those are settled the
specification asks software to keep the rate of epoch steps below the
wrap, and the block applies every restart within one round.

Resets
------

``rst_n`` is synchronized by two flops and resets every control flop. RAMs
are not cleared: the history is masked by sample counts, the correlator
store is cleared by the first sample of a stream, and every other RAM is
written before it is read.
