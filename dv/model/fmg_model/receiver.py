"""Transaction-level model of one stream: detection, fine timing, demodulation."""

from dataclasses import dataclass, field

import numpy as np

from .params import CLOCK_HZ, FFT_SIZE, PILOTS, USED, bin_of

FRAC_BITS = 13
ONE = 1 << FRAC_BITS
THR_ONE = 1 << 16
DECISION_LATENCY = 26400
POST_MARGIN = 16
PLATEAU_HOLD = 16
SEARCH_HALF_MAX = 32
XCORR_EARLY_MAX = 48
FAR_REACH_MAX = 224
FAR_LENGTH = 64
RESUME_REACH = 1024
SETTLE_MARGIN = 64
XCORR_LATE = 15
SIGN_LENGTH = 128
REL_MAX = 65535
PILOT_PAIRS = (13, 38, 63, 88)
PILOT_PAIR_SPAN = 101
SIGN_MARGIN = 2.0**-4
SLIP_MARGIN = 2.0**-5
PAIR_WRAP_MARGIN = SLIP_MARGIN * 2 * np.pi * PILOT_PAIR_SPAN / FFT_SIZE
PILOT_REL_MIN = 2
LOW_MARGIN = 2.0**-10
ALTERNATES_MAX = 16
CP_BY_SEL = (64, 32, 16, 8)
GAIN_SHIFT_MAX = 10
QUOTIENT_MAX = 8 - 2.0**-14
WINDOW_CYCLES = 256
READ_START_SLACK = 64
SLIP_POST_MIN = 900
SLIP_POST_MAX = 1100
RECORD_ARRIVAL_MAX = 1180


@dataclass
class StreamConfig:
    """Working copy of a stream's CONFIG, THRESHOLD and PLACEMENT registers."""

    cp_sel: int = 0
    pseudo_enable: int = 1
    alpha_shift: int = 1
    lam: int = 33
    search_half: int = 32
    xcorr_early: int = 32
    thr64: int = 0x6000
    thr128: int = 0x4000
    arrival_shift: int = 2
    backoff: int = 4
    symbols: int = 4
    far_reach: int = 224

    @property
    def cp(self):
        return CP_BY_SEL[self.cp_sel]

    @property
    def half(self):
        return min(self.search_half, SEARCH_HALF_MAX)

    @property
    def early(self):
        return min(self.xcorr_early, XCORR_EARLY_MAX)

    @property
    def reach(self):
        return min(self.far_reach, FAR_REACH_MAX)

    def registers(self):
        config = (
            self.cp_sel
            | (self.pseudo_enable << 2)
            | (self.alpha_shift << 4)
            | (self.lam << 8)
            | (self.search_half << 16)
            | (self.xcorr_early << 24)
        )
        threshold = self.thr64 | (self.thr128 << 16)
        placement = self.arrival_shift | (self.backoff << 8) | (self.symbols << 16) | (self.far_reach << 24)
        return {"CONFIG": config, "THRESHOLD": threshold, "PLACEMENT": placement}


def round_half_up(value):
    return int(np.floor(value + 0.5))


def clamp_components(values, low, high):
    return np.clip(values.real, low, high) + 1j * np.clip(values.imag, low, high)


def sat8(values):
    return clamp_components(values, -QUOTIENT_MAX, QUOTIENT_MAX)


def gain_shift(exponent):
    return min(GAIN_SHIFT_MAX, max(0, -2 - exponent))


def keep_bits(codes, sample_w):
    """Cut s2.13 codes to sample_w bits: add half an LSB, drop, saturate."""
    drop = 16 - sample_w
    if drop == 0:
        return np.asarray(codes, dtype=np.int64)
    codes = np.asarray(codes, dtype=np.int64)
    kept = ((codes + (1 << (drop - 1))) >> drop) << drop
    top = ((1 << (sample_w - 1)) - 1) << drop
    return np.minimum(kept, top)


class Reference:
    """Preamble table (section-B bins, s2.13) and its time-domain copy."""

    def __init__(self, table_codes):
        codes = np.asarray(table_codes, dtype=np.int64)
        self.codes = codes
        self.table = (codes[:, 0] + 1j * codes[:, 1]) / ONE
        self.time = np.fft.ifft(self.table) * (FFT_SIZE / 16)
        ref = self.time[:SIGN_LENGTH]
        self.signs = np.where(ref.real >= 0, 1.0, -1.0) - 1j * np.where(ref.imag >= 0, 1.0, -1.0)

    def with_prefix(self, cp):
        return np.concatenate([self.time[FFT_SIZE - cp :], self.time])


def table_codes_from(freq):
    """s2.13 codes of a frequency-domain table, rounded half up."""
    re = np.floor(freq.real * ONE + 0.5).astype(np.int64)
    im = np.floor(freq.imag * ONE + 0.5).astype(np.int64)
    return np.stack([re, im], axis=1)


class IntSums:
    """Exact P and R of one lag over a slice, samples before `start` at zero."""

    def __init__(self, re, im, lag, window):
        count = len(re)

        def delayed(values):
            out = np.zeros(count, dtype=np.int64)
            out[lag:] = values[: count - lag]
            return out

        old_re, old_im = delayed(re), delayed(im)
        p_re = re * old_re + im * old_im
        p_im = im * old_re - re * old_im
        power = re * re + im * im

        def running(values):
            total = np.concatenate([[0], np.cumsum(values)])
            ends = np.arange(1, count + 1)
            return total[ends] - total[np.maximum(ends - window, 0)]

        self.p = running(p_re).astype(float) + 1j * running(p_im).astype(float)
        self.r_int = running(power)
        self.r = self.r_int.astype(float)

    def metric(self):
        safe = np.where(self.r > 0, self.r, 1.0)
        return np.where(self.r > 0, np.abs(self.p) ** 2 / safe**2, 0.0)


def cfo_estimate(p64a, p128a, p128b):
    e64 = float(np.angle(p64a)) * 2 / np.pi
    e128 = float(np.angle(p128a + p128b)) / np.pi
    unwrapped = None
    for k in (0, -1, 1):
        candidate = e128 + 2 * k
        if unwrapped is None or abs(candidate - e64) < abs(unwrapped - e64):
            unwrapped = candidate
    return unwrapped + (e64 - unwrapped) / 8


def cfo_field(offset):
    return int(np.clip(round_half_up(offset * ONE), -32768, 32767))


def derotate(values, first_index, field_value):
    """exp(-j 2 pi e i / 256) with e = field / 2^13, phase exact modulo 2^21."""
    index = (first_index + np.arange(len(values), dtype=np.int64)) & 0xFFFFFFFF
    phase = ((field_value * index) & ((1 << 21) - 1)) / float(1 << 21)
    return values * np.exp(-2j * np.pi * phase)


def pseudo_exponent(r128_int):
    if r128_int <= 0:
        return -12
    leading = int(r128_int).bit_length() - 1
    return int(np.clip((leading - 33) // 2, -12, 2))


def pilot_signs(pilots, phase):
    """BPSK sign of every pilot against a previous phase, and how close each decision was.

    The margin is |Re(Zp exp(-j phase))| / |Zp|, the cosine of the pilot's
    angle from the decision axis.
    """
    signs = {}
    margins = {}
    for p, z in pilots.items():
        turned = z * np.exp(-1j * phase)
        signs[p] = 1.0 if turned.real >= 0 else -1.0
        margins[p] = abs(turned.real) / abs(z) if abs(z) > 0 else 0.0
    return signs, margins


def common_phase(pilots, signs):
    return float(np.angle(sum(signs[p] * pilots[p] for p in pilots)))


def sign_choices(signs, margins):
    """Every sign set reached by flipping any of the pilots decided within SIGN_MARGIN."""
    close = [p for p in signs if margins[p] < SIGN_MARGIN]
    choices = []
    for mask in range(1, 1 << len(close)):
        flipped = dict(signs)
        for bit, p in enumerate(close):
            if mask >> bit & 1:
                flipped[p] = -flipped[p]
        choices.append(flipped)
    return choices


def track_signs(pilots, previous_phase, alternates):
    """The model's pilot signs, and the other sign sets the block may reach.

    Other sets come from pilots near the decision axis and from the phases
    the previous symbol could have taken instead.
    """
    signs, margins = pilot_signs(pilots, previous_phase)
    others = sign_choices(signs, margins)
    for alternate in alternates:
        alternate_signs, alternate_margins = pilot_signs(pilots, alternate)
        others.append(alternate_signs)
        others += sign_choices(alternate_signs, alternate_margins)
    unique = []
    for choice in others:
        if choice != signs and choice not in unique:
            unique.append(choice)
    return signs, unique[:ALTERNATES_MAX]


def pair_angle(pilots, signs):
    return float(np.angle(sum(signs[p] * pilots[p] * np.conj(signs[-p] * pilots[-p]) for p in PILOT_PAIRS)))


def slip_call(delta):
    if delta > 0.5:
        return -1
    if delta < -0.5:
        return 1
    return 0


def slip_spread(pilots, signs, others):
    """Samples by which the block's later windows may lie from the model's, from this window's slip.

    The block may call another slip at the slip threshold, next to the pair
    angle's wrap, and under any sign set it may reach instead.
    """
    angle = pair_angle(pilots, signs)
    if np.pi - abs(angle) <= PAIR_WRAP_MARGIN:
        return 2
    calls = set()
    for choice in [signs] + others:
        delta = pair_angle(pilots, choice) * FFT_SIZE / (2 * np.pi * PILOT_PAIR_SPAN)
        calls |= {slip_call(delta - SLIP_MARGIN), slip_call(delta + SLIP_MARGIN)}
    return max(calls) - min(calls)


@dataclass
class ReadStart:
    """Earliest, nominal and latest cycle in which a window's read may start.

    The latest is the start with the FFT free plus the longest wait for
    windows of other streams, which is added once and never carried on.
    """

    low: int
    nominal: int
    free: int
    wait: int = 0

    @property
    def high(self):
        return self.free + self.wait

    def after(self, ready, leave):
        """The read start of the stream's next window, whose last sample arrives at ready."""
        return ReadStart(
            low=max(ready, leave, self.low + WINDOW_CYCLES),
            nominal=max(ready, leave, self.nominal + WINDOW_CYCLES) + READ_START_SLACK // 2,
            free=max(ready, leave, self.free + WINDOW_CYCLES) + READ_START_SLACK,
            wait=self.wait,
        )


def first_read(ready, leave, wait=0):
    start = max(ready, leave)
    return ReadStart(start, start + READ_START_SLACK // 2, start + READ_START_SLACK, wait)


def slip_reach(calling, later_ready, leave):
    """Which later window a slip of the calling window reaches: (earliest, nominal, latest).

    Each is a count of windows after the caller, 1 for the next one, and
    len(later_ready) + 1 when the slip reaches no window of the frame. The
    slip reaches the first window whose read has not started when it is
    posted, 900 to 1,100 cycles after the caller's read started.
    """
    posted = ReadStart(calling.low + SLIP_POST_MIN, calling.nominal + (SLIP_POST_MIN + SLIP_POST_MAX) // 2, calling.high + SLIP_POST_MAX)
    none = len(later_ready) + 1
    earliest = nominal = latest = none
    start = calling
    for count, ready in enumerate(later_ready, start=1):
        start = start.after(ready, leave)
        if earliest == none and start.high > posted.low:
            earliest = count
        if nominal == none and start.nominal > posted.nominal:
            nominal = count
        if latest == none and start.low > posted.high:
            latest = count
    return earliest, nominal, latest


def parabola(c_minus, c_zero, c_plus):
    curvature = c_minus - 2 * c_zero + c_plus
    if curvature >= 0:
        return 0.0
    return float(np.clip((c_minus - c_plus) / (2 * curvature), -0.5, 0.5))


@dataclass
class Decision:
    found: bool
    post_index: int
    first_peak: int
    predicted_end: int
    cfo: float
    cfo_field: int
    peak: int = 0
    peak_metric: float = 0.0
    peak_margin: float = 0.0
    arrival_lag: int = 0
    arrival_margin: float = 0.0
    near_body: int = 0
    section_b_body: int = 0
    far: int = 0
    far_lag: int = 0
    lost: int = 0
    start_index: int = 0
    frac: float = 0.0
    frac_field: int = 0
    low: int = 0
    low_ambiguous: bool = False
    metric_field: int = 0
    exponent: int = 0
    first_peak_power: int = 0


@dataclass
class SymbolResult:
    symbol: int
    window: int
    phase: float
    delta: float
    values: np.ndarray
    power: np.ndarray
    rel: np.ndarray
    ambiguous: bool = False
    optional: bool = False
    window_free: bool = False
    alternate: int = None
    read: "ReadStart" = None


@dataclass
class FrameResult:
    decision: Decision
    frame_count: int
    windows: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    section_b_window: int = 0
    release: int = 0
    leave: int = 0
    resume: int = 0
    search_sample: int = 0
    reentry: int = 0
    reentry_latest: int = 0
    settled: bool = True
    tracked_start: bool = False


@dataclass
class StreamResult:
    frames: list = field(default_factory=list)
    false_detections: list = field(default_factory=list)


class StreamModel:
    """One stream of the block, from correlator start to its records."""

    def __init__(
        self,
        codes,
        cfg,
        reference,
        rate,
        sample_w=16,
        job_samples=8,
        next_cfg=None,
        arrival_cycles=None,
        fft_wait=0,
    ):
        reduced = keep_bits(codes, sample_w)
        self.re = reduced[:, 0]
        self.im = reduced[:, 1]
        self.samples = (self.re + 1j * self.im) / ONE
        self.count = len(self.re)
        self.cfg = cfg
        self.next_cfg = next_cfg
        self.reference = reference
        self.rate = rate
        self.job_samples = job_samples
        if arrival_cycles is None:
            arrival_cycles = np.arange(self.count, dtype=np.int64) * int(CLOCK_HZ) // int(rate)
        self.arrival_cycles = np.asarray(arrival_cycles, dtype=np.int64)
        self.fft_wait = fft_wait

    def arrival(self, index):
        """Case cycle in which sample index arrives, extrapolated past the last one."""
        last = self.count - 1
        if index <= last:
            return int(self.arrival_cycles[index])
        return int(self.arrival_cycles[last]) + (index - last) * int(CLOCK_HZ) // int(self.rate)

    # correlator over [start, stop)
    def sums(self, start, stop, lag, window):
        return IntSums(self.re[start:stop], self.im[start:stop], lag, window)

    def find_plateau(self, start, resume=0, power_floor=None):
        """Next plateau after the correlator start: (first sample, end, too long) or None.

        Samples before resume are not compared. The sums of a compared sample
        reach back less than RESUME_REACH samples, so they are built from there.
        With power_floor (TRACK) a plateau starts only where 16 R128 reaches it.
        """
        cp = self.cfg.cp
        gate = max(start + 255 + cp, resume)
        start = max(start, resume - RESUME_REACH)
        longest = 256 + 2 * cp
        stop = min(self.count, start + 4096)
        while True:
            short = self.sums(start, stop, 64, 192 + cp)
            metric = short.metric()
            above = (metric * THR_ONE >= self.cfg.thr64) & (short.r > 0)
            opens = above
            if power_floor is not None:
                opens = above & (16 * self.sums(start, stop, 128, 128 + cp).r_int >= power_floor)
            first = max(gate - start, 0)
            hits = np.nonzero(opens[first:])[0]
            if len(hits):
                # The plateau's last sample is the PLATEAU_HOLD-th in a row
                # below the threshold, and it still competes for the first peak.
                # Sample number longest + 1 without that end is a false detection.
                n0 = first + int(hits[0])
                below = (~above[n0 + 1 :]).astype(int)
                runs = np.convolve(below, np.ones(PLATEAU_HOLD, dtype=int), mode="valid")
                ends = np.nonzero(runs >= PLATEAU_HOLD)[0]
                if len(ends):
                    last = n0 + 1 + int(ends[0]) + PLATEAU_HOLD - 1
                    if last - n0 + 1 > longest + 1:
                        return start + n0, start + n0 + longest, True
                    return start + n0, start + last + 1, False
                if n0 + longest + 1 <= len(above):
                    return start + n0, start + n0 + longest, True
            if stop >= self.count:
                return None
            stop = min(self.count, stop + 4096)

    def run(self, start=0):
        result = StreamResult()
        frame_count = 0
        resume = start
        # the frame whose windows are due, and whether the stream tracks it
        open_frame = None
        tracking = False
        while start < self.count:
            floor = open_frame.decision.first_peak_power if tracking else None
            plateau = self.find_plateau(start, resume, floor)

            # the open frame's last window is read first
            if open_frame is not None and (plateau is None or plateau[0] >= open_frame.reentry):
                if tracking:
                    start = resume = open_frame.reentry
                    self.enter_search()
                open_frame = None
                tracking = False
                continue
            if plateau is None:
                break
            n0, end, too_long = plateau
            base = max(start, resume - RESUME_REACH)
            if too_long:
                result.false_detections.append(("plateau", end))
                start = resume = end + 1
                open_frame = None
                tracking = False
                self.enter_search()
                continue

            decision = self.decide(base, n0, end)
            if decision is None:
                break
            arrival = decision.post_index + self.job_samples
            is_open = open_frame is not None and arrival < open_frame.reentry
            if not decision.found:
                # The sums run on after a false decision. With a frame open the
                # stream goes back to TRACK, otherwise to SEARCH, which clears
                # them only for a new prefix.
                result.false_detections.append(("metric", decision.post_index))
                resume = arrival + 1
                tracking = is_open
                if not is_open:
                    open_frame = None
                    if self.enter_search():
                        start = resume
                continue

            frame = self.demodulate(decision, frame_count)
            if frame is None:
                break
            if result.frames:
                shown = max(frame.leave, self.arrival(decision.post_index))
                self.cut_short(result.frames[-1], frame, arrival, shown, n0, tracking)
            result.frames.append(frame)
            frame_count += 1

            # The stream searches on the same sums while it tracks the new frame.
            # The replaced frame's last window no longer ends anything.
            open_frame = frame
            tracking = True
            resume = arrival + 1
        self.check_settled(result)
        return result

    def enter_search(self):
        """Copy a register write made while a frame tracked; True when the prefix changed."""
        if self.next_cfg is None:
            return False
        changed = self.next_cfg.cp_sel != self.cfg.cp_sel
        self.cfg = self.next_cfg
        self.next_cfg = None
        return changed

    def cut_short(self, tracked, frame, arrival, shown, plateau_start, tracking):
        """Mark the earlier frame's windows not started when the new decision arrives.

        The block drops them, but how many it still sends is free, so they stay
        in the records as optional. A window starts once the FRAME has left and
        its last sample is in, which the model knows only to within a few dozen
        samples, so both frames are unsettled when a window or the plateau lies
        that close to the edge.

        A started window's record is discarded at the output buffer when the new
        FRAME is first shown no later than the cycle after its header arrives.
        The new FRAME is shown no sooner than shown, so a record whose header
        may arrive in the cycle before that or later is optional too.
        """
        for symbol in tracked.symbols:
            started = max(symbol.window + FFT_SIZE, tracked.release)
            if abs(started - arrival) < SETTLE_MARGIN:
                tracked.settled = frame.settled = False
            if started > arrival and not symbol.optional:
                symbol.optional = True
            if symbol.read is not None and symbol.read.high + RECORD_ARRIVAL_MAX >= shown - 1:
                symbol.optional = True
        frame.tracked_start = tracking
        if tracking and plateau_start - tracked.resume < SETTLE_MARGIN:
            frame.settled = False

    def check_settled(self, result):
        """Mark frames whose detection could depend on where search restarted.

        The block re-enters search when the last window has been read, which
        the model knows only to within a few dozen samples. A frame is
        settled when every sum that found it starts after that point, or when
        it was found while the previous frame was tracked.
        """
        for previous, frame in zip(result.frames, result.frames[1:]):
            if frame.tracked_start:
                continue
            cp = self.cfg.cp
            plateau_start = frame.decision.first_peak - (256 + 2 * cp)
            earliest = plateau_start - (256 + cp)
            if earliest <= previous.reentry_latest:
                frame.settled = False

    def decide(self, start, n0, end):
        cfg = self.cfg
        cp = cfg.cp
        half = cfg.half
        early = cfg.early

        # first peak over the plateau
        long_sums = self.sums(start, min(self.count, end + 1), 128, 128 + cp)
        short_sums = self.sums(start, min(self.count, end + 1), 64, 192 + cp)
        m128 = long_sums.metric()
        first_peak = n0 + int(np.argmax(m128[n0 - start : end - start]))
        first_peak_power = int(long_sums.r_int[first_peak - start])
        predicted_end = first_peak + 256 + cp
        post_index = predicted_end + half + POST_MARGIN
        if post_index >= self.count:
            return None

        # offset from the first peak and the predicted section-B end
        later = self.sums(start, predicted_end + 1, 128, 128 + cp)
        p64a = short_sums.p[first_peak - start]
        p128a = long_sums.p[first_peak - start]
        p128b = later.p[predicted_end - start]
        offset = cfo_estimate(p64a, p128a, p128b)
        field_value = cfo_field(offset)
        decision = Decision(
            found=False,
            post_index=post_index,
            first_peak=first_peak,
            predicted_end=predicted_end,
            cfo=field_value / ONE,
            cfo_field=field_value,
            first_peak_power=first_peak_power,
        )

        # Derotated job buffer, zero before the correlator start, with the phase
        # counted from the span's first sample.
        low = predicted_end - half - early - 511 - 2 * cp
        high = predicted_end + half + POST_MARGIN
        raw = np.zeros(high - low + 1, dtype=complex)
        first = max(low, start)
        raw[first - low :] = self.samples[first : high + 1]
        clean = derotate(raw, 0, field_value)

        # combined metric with the pseudo-path in the section-B sums only
        exponent = pseudo_exponent(long_sums.r_int[first_peak - start])
        gain = 0.0
        if cfg.pseudo_enable:
            gain = 2.0 ** (exponent - cfg.alpha_shift)
        decision.exponent = exponent
        mixed = clean.copy()
        origin = predicted_end - 255 - cp - cfg.lam
        pseudo = gain * self.reference.with_prefix(cp)
        for offset_in, value in enumerate(pseudo):
            position = origin + offset_in - low
            if 0 <= position < len(mixed):
                mixed[position] += value

        window = 128 + cp
        sums_a = lag_sums_float(clean, 128, window)
        sums_b = lag_sums_float(mixed, 128, window)
        candidates = np.arange(predicted_end - half, predicted_end + half + 1)
        pa = sums_a[0][candidates - 256 - cp - low]
        ra = sums_a[1][candidates - 256 - cp - low]
        pb = sums_b[0][candidates - low]
        rb = sums_b[1][candidates - low]
        denominator = (ra + rb) ** 2
        combined = np.where(denominator > 0, np.abs(pa + pb) ** 2 / np.where(denominator > 0, denominator, 1), 0.0)
        best = int(np.argmax(combined))
        peak = int(candidates[best])
        peak_metric = float(combined[best])
        others = np.delete(combined, best)
        decision.peak = peak
        decision.peak_metric = peak_metric
        decision.peak_margin = float((peak_metric - others.max()) / peak_metric) if peak_metric > 0 and len(others) else 1.0
        if peak_metric * THR_ONE < cfg.thr128:
            return decision

        # first arrival from the sign cross-correlation
        def correlation_power(lags, signs, first=0):
            power = np.empty(len(lags))
            for position, lag in enumerate(lags):
                begin = peak - 255 + lag + first - low
                segment = clean[begin : begin + len(signs)]
                power[position] = abs(np.sum(segment * signs)) ** 2
            return power

        def fraction(power, chosen):
            if 0 < chosen < len(power) - 1:
                return parabola(power[chosen - 1], power[chosen], power[chosen + 1])
            return 0.0

        lags = np.arange(-early, XCORR_LATE + 1)
        power = correlation_power(lags, self.reference.signs)
        strongest = power.max()
        threshold = strongest * 2.0 ** (-cfg.arrival_shift)
        chosen = int(np.nonzero(power >= threshold)[0][0])
        arrival = int(lags[chosen])
        margin = 1.0
        if threshold > 0:
            margin = float(np.min(np.abs(power[: chosen + 1] - threshold)) / threshold)
        frac = fraction(power, chosen)
        near_body = peak - 255 + arrival
        body = near_body

        # Far scan on the two reference halves apart. A replica 128 lags ahead
        # of a path reaches the second half only, through section B's prefix.
        reach = cfg.reach
        if reach > early and strongest > 0:
            far_lags = np.arange(-reach, -early)
            first_half = 4 * correlation_power(far_lags, self.reference.signs[:FAR_LENGTH])
            second_half = 4 * correlation_power(far_lags, self.reference.signs[FAR_LENGTH:], FAR_LENGTH)
            weaker = np.minimum(first_half, second_half)
            level = strongest / 2
            crossing = np.nonzero(weaker >= level)[0]
            scanned = weaker if not len(crossing) else weaker[: int(crossing[0]) + 1]
            margin = min(margin, float(np.min(np.abs(scanned - level)) / level))
            if len(crossing):
                far_chosen = int(crossing[0])
                decision.far = 1
                decision.far_lag = int(far_lags[far_chosen])
                body = peak - 255 + decision.far_lag
                frac = fraction(first_half + second_half, far_chosen)

                # the near window could sit on the first path's replica, so it takes the near peak
                strongest_index = int(np.argmax(power))
                near_body = peak - 255 + int(lags[strongest_index])

                # A first path before sample 0 has no input time
                if body - 256 - 2 * cp < 0:
                    decision.lost = 1
                    body = near_body
                    frac = fraction(power, strongest_index)

        # a near start before sample 0 keeps its place and takes the time of sample 0
        if body - 256 - 2 * cp < 0:
            decision.lost = 1

        decision.found = True
        decision.arrival_lag = arrival
        decision.arrival_margin = margin if threshold > 0 else 0.0
        decision.near_body = near_body
        decision.section_b_body = body
        decision.start_index = body - 256 - 2 * cp
        decision.frac = frac
        decision.frac_field = int(np.clip(round_half_up(frac * 128), -128, 127))
        decision.low = int(peak_metric * THR_ONE < 2 * cfg.thr128)
        decision.low_ambiguous = abs(peak_metric * THR_ONE - 2 * cfg.thr128) <= LOW_MARGIN * 2 * cfg.thr128
        decision.metric_field = int(min(31, np.floor(32 * peak_metric)))
        return decision

    def window_values(self, start, field_value, gain, origin):
        # The window gain is left out, so its sat16 becomes a clamp at 2^-gain of
        # full scale, both before and after the derotation. The phase counts from
        # the section-B window's first sample (origin), and only the clamp after
        # the derotation can tell.
        low = -32768 * 2.0**-gain / ONE
        high = 32767 * 2.0**-gain / ONE
        raw = clamp_components(self.samples[start : start + FFT_SIZE], low, high)
        turned = clamp_components(derotate(raw, start - origin, field_value), low, high)
        return np.fft.fft(turned) / 16

    def demodulate(self, decision, frame_count):
        cfg = self.cfg
        cp = cfg.cp
        field_value = decision.cfo_field
        gain = gain_shift(decision.exponent)
        body = decision.near_body
        section_b_window = body - cfg.backoff
        frame = FrameResult(decision=decision, frame_count=frame_count, section_b_window=section_b_window)

        # channel estimate from section B
        table = self.reference.table
        received = self.window_values(section_b_window, field_value, gain, section_b_window)
        estimate = np.zeros(FFT_SIZE, dtype=complex)
        for k in USED:
            if k % 2 == 0:
                reference = table[bin_of(k)]
                magnitude = abs(reference) ** 2
                estimate[bin_of(k)] = received[bin_of(k)] * np.conj(reference) / magnitude if magnitude else 0
        for k in USED:
            if k % 2 and abs(k) >= 3:
                estimate[bin_of(k)] = (estimate[bin_of(k - 1)] + estimate[bin_of(k + 1)]) / 2
        estimate[bin_of(1)] = (estimate[bin_of(-2)] + 3 * estimate[bin_of(2)]) / 4
        estimate[bin_of(-1)] = (3 * estimate[bin_of(-2)] + estimate[bin_of(2)]) / 4
        odd = np.array([k for k in USED if k % 2])
        noise = float(np.sum(np.abs(received[bin_of(odd)]) ** 2) / 100)
        if noise > 0:
            rel = np.minimum(REL_MAX, np.floor(16 * np.abs(estimate) ** 2 / noise + 0.5))
        else:
            rel = np.full(FFT_SIZE, float(REL_MAX))

        # channel power against the frame's mean over the used carriers
        used_power = np.abs(estimate[bin_of(USED)]) ** 2
        mean_power = float(np.mean(used_power))
        power = used_power / mean_power if mean_power > 0 else np.zeros(len(USED))

        # symbols, with pilot tracking and slips
        period = FFT_SIZE + cp
        leave = self.arrival(decision.section_b_body + 255) + DECISION_LATENCY
        shift = 0
        pending = []
        settled = 0
        either = {}
        previous_phase = 0.0
        alternates = []
        spread = 0
        read = None
        weak_pilot = bool(np.any(rel[bin_of(np.array(PILOTS))] < PILOT_REL_MIN))
        last_end = section_b_window + FFT_SIZE - 1
        for symbol in range(cfg.symbols):
            for when, step in list(pending):
                if when == symbol:
                    shift += step
                    pending.remove((when, step))
            start = body - cfg.backoff + (symbol + 1) * period + shift
            if start + FFT_SIZE > self.count:
                return None
            ready = self.arrival(start + FFT_SIZE - 1)
            read = first_read(ready, leave, self.fft_wait) if read is None else read.after(ready, leave)
            values = self.window_values(start, field_value, gain, section_b_window)
            raw_pilots = {p: sat8(values[bin_of(p)] / estimate[bin_of(p)]) for p in PILOTS}
            signs, others = track_signs(raw_pilots, previous_phase, alternates)
            alternates = [common_phase(raw_pilots, choice) for choice in others]
            near_wrap = np.pi - abs(pair_angle(raw_pilots, signs)) <= PAIR_WRAP_MARGIN
            window_free = spread > 1
            ambiguous = weak_pilot or bool(others) or near_wrap or window_free

            pilots = {p: signs[p] * raw_pilots[p] for p in PILOTS}
            phase = common_phase(raw_pilots, signs)
            pair_sum = sum(pilots[p] * np.conj(pilots[-p]) for p in PILOT_PAIRS)
            delta = float(np.angle(pair_sum)) * FFT_SIZE / (2 * np.pi * PILOT_PAIR_SPAN)
            k = USED.astype(float)
            correction = np.exp(-1j * (phase + 2 * np.pi * k * delta / FFT_SIZE))
            equalized = sat8(values[bin_of(USED)] / estimate[bin_of(USED)]) * correction
            alternate = None
            if symbol in either:
                alternate = start + either[symbol][0]
            frame.symbols.append(
                SymbolResult(
                    symbol=symbol,
                    window=start,
                    phase=phase,
                    delta=delta,
                    values=equalized,
                    power=power,
                    rel=rel[bin_of(USED)],
                    ambiguous=ambiguous,
                    window_free=window_free,
                    alternate=alternate,
                    read=read,
                )
            )
            frame.windows.append(start)
            last_end = start + FFT_SIZE - 1
            previous_phase = phase

            # The later windows as they stand, for the reach of a slip from this one
            later_ready = []
            later_shift = shift
            for later in range(symbol + 1, cfg.symbols):
                later_shift += sum(step for when, step in pending if when == later)
                last = body - cfg.backoff + (later + 1) * period + later_shift + FFT_SIZE - 1
                later_ready.append(self.arrival(last))
            earliest, nominal, latest = slip_reach(read, later_ready, leave)

            # A slip the block may call otherwise moves every later window. One
            # sample is within the window tolerance, two or more are not.
            if earliest <= len(later_ready) and (symbol >= settled or spread):
                spread += 2 if weak_pilot else slip_spread(raw_pilots, signs, others)

            # Where the model cannot tell whether this window's read started
            # before a slip was posted, the other choice could call a slip of
            # its own, and the windows after it are no longer defined.
            if symbol in either:
                offset, moved = either[symbol]
                other_delta = delta + offset
                other_calls = {slip_call(other_delta - SLIP_MARGIN), slip_call(other_delta + SLIP_MARGIN)}
                if (moved and symbol >= settled and abs(delta) > 0.5) or (not moved and other_calls != {0}):
                    spread += 2

            # A window read before the previous slip took effect calls none
            if symbol >= settled and abs(delta) > 0.5:
                step = -1 if delta > 0 else 1
                reach = symbol + nominal
                pending.append((reach, step))
                settled = reach
                for later in range(symbol + earliest, min(symbol + latest, cfg.symbols)):
                    either[later] = (-step, True) if later >= reach else (step, False)

        # Search sample, unless the last window's read ends after it
        release = decision.section_b_body + 255 + int(np.ceil(DECISION_LATENCY * self.rate / CLOCK_HZ))
        frame.release = release
        frame.leave = leave
        frame.resume = decision.post_index + self.job_samples + 1
        frame.search_sample = last_end + 1 + 64 + cp
        last_ready = self.arrival(last_end)
        last_read = first_read(last_ready, leave, self.fft_wait) if read is None else read
        frame.reentry = max(frame.search_sample, self.index_after(last_read.nominal + WINDOW_CYCLES))
        frame.reentry_latest = max(frame.search_sample, self.index_after(last_read.high + WINDOW_CYCLES))
        return frame

    def index_after(self, cycle):
        """First sample index that arrives after the given case cycle."""
        index = int(np.searchsorted(self.arrival_cycles, cycle, side="right"))
        if index < self.count:
            return index
        last = self.count - 1
        return last + (cycle - self.arrival(last)) // (int(CLOCK_HZ) // int(self.rate)) + 1


def lag_sums_float(values, lag, window):
    count = len(values)
    older = np.zeros(count, dtype=complex)
    older[lag:] = values[: count - lag]
    products = values * np.conj(older)
    power = np.abs(values) ** 2

    def running(items):
        total = np.concatenate([[0], np.cumsum(items)])
        ends = np.arange(1, count + 1)
        return total[ends] - total[np.maximum(ends - window, 0)]

    return running(products), running(power)
