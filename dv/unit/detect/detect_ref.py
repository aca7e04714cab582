"""Bring-up reference for sensor framing and peak detection.

Follows Arua-PTV interface (Sensor stream) and Arua-PTV processing (Pixels
and column sums, Scaling by a float factor, Censored running windows,
Threshold, Local maximum).
"""

from dataclasses import dataclass, field

LANES = 4
PIX_MAX = 1023
SCALE_MAX = (1 << 24) - 1
CENSOR_LAG_BEATS = 4
REPRIME_RUN = 8
PRIME_CELLS = 16

# Event counts of the last run, to show which rules a case reached
STATS = {"censored": 0, "reprimed": 0, "edge": 0, "one_half": 0}

KIND_PEAK = 0
KIND_SOF = 1
KIND_EOF = 2
KIND_STOP = 3


def fp_value(code):
    """Split a 7-bit float factor into mantissa and signed exponent."""
    mantissa = code & 7
    exponent = (code >> 3) & 15
    if exponent >= 8:
        exponent -= 16
    return mantissa, exponent


def fp_code(mantissa, exponent):
    return ((exponent & 15) << 3) | (mantissa & 7)


def scale(value, code):
    mantissa, exponent = fp_value(code)
    product = (8 + mantissa) * value
    if exponent >= 3:
        result = product << (exponent - 3)
    else:
        result = product >> (3 - exponent)
    return min(result, SCALE_MAX)


@dataclass
class Config:
    width: int = 64
    height: int = 16
    black: int = 64
    ref16: int = 1
    guard: int = 2
    censor: int = 0x0C
    edge: int = 0x10
    k: int = 0x14
    min_amp: int = 24
    r1: int = 0x14
    r2: int = 0x0A
    rb: int = 0x22
    max_cand: int = 4
    gap: int = 1
    run: int = 1

    def link_bits(self):
        value = self.r1
        value = (value << 7) | self.r2
        value = (value << 7) | self.rb
        value = (value << 3) | self.max_cand
        value = (value << 2) | self.gap
        return value

    def pack(self):
        """cfg_t as a single integer, first field in the top bits."""
        value = self.width
        value = (value << 11) | self.height
        value = (value << 10) | self.black
        value = (value << 1) | self.ref16
        value = (value << 2) | self.guard
        value = (value << 7) | self.censor
        value = (value << 7) | self.edge
        value = (value << 7) | self.k
        value = (value << 10) | self.min_amp
        value = (value << 26) | self.link_bits()
        value = (value << 1) | self.run
        return value


@dataclass
class Frame:
    cfg: Config
    rows: list = field(default_factory=list)
    line: list = field(default_factory=list)
    broken: bool = False
    aborted: bool = False


def frame_stream(events):
    """Split a beat stream into frames as the Sensor stream section states.

    events holds ("cfg", Config), ("room", flag), ("idle", cycles) and
    ("beat", tuser, tlast, [4 raw codes]), one beat per cycle. The room flag
    stands for the peak FIFO's room for a new frame, which the fitter gives.
    Returns the closed frames in order and the input error count. A
    "stop" marker sits among the frames where a run ends: at a start of
    frame with run 0, or with a width or height other than the last
    numbered frame's, once the run has a numbered frame.

    Cycle timing matters in one case only, which the design adds to the
    specification: the zero row that evaluates a frame's last row must end
    before the next frame's second line can start. A start of frame that
    finds more zero-row beats left than the new line has beats is ignored
    and counted as an input error.
    """
    frames = []
    errors = 0
    state = "idle"
    armed = True
    current = None
    cfg_next = Config()
    cycle = 0
    zero_end = -1
    run_geometry = None
    room = True

    def close(broken):
        nonlocal zero_end
        current.broken = broken
        frames.append(current)
        beats = current.cfg.width // LANES
        if broken and current.rows:
            zero_end = cycle + beats - len(current.line) - 1
        elif not broken:
            zero_end = cycle + beats

    for event in events:
        if event[0] == "cfg":
            cfg_next = event[1]
            continue
        if event[0] == "reset":
            if state == "open":
                current.aborted = True
                frames.append(current)
            frames.append("reset")
            state = "idle"
            armed = True
            zero_end = -1
            run_geometry = None
            cycle += event[1]
            continue
        if event[0] == "room":
            room = event[1]
            continue
        if event[0] == "idle":
            cycle += event[1]
            continue
        _, tuser, tlast, pixels = event
        cycle += 1
        if tuser:
            if state == "open":
                errors += 1
                close(True)
            if run_geometry is not None and (
                    not cfg_next.run or (cfg_next.width, cfg_next.height) != run_geometry):
                frames.append("stop")
                run_geometry = None
            if not cfg_next.run:
                state = "ignore"
                continue
            if zero_end - cycle + 1 > cfg_next.width // LANES or not room:
                errors += 1
                state = "ignore"
                continue
            current = Frame(cfg=cfg_next)
            state = "open"
        elif state == "ignore":
            continue
        elif state == "idle":
            if armed:
                errors += 1
                armed = False
            continue

        beats = current.cfg.width // LANES
        column = len(current.line)
        if bool(tlast) != (column == beats - 1):
            errors += 1
            close(True)
            state = "idle"
            armed = True
            continue
        current.line.append(list(pixels))
        if column == beats - 1:
            current.rows.append(current.line)
            current.line = []
            if len(current.rows) == 1:
                run_geometry = (current.cfg.width, current.cfg.height)
            if len(current.rows) == current.cfg.height:
                close(False)
                state = "idle"
                armed = True
    return frames, errors


def window_pass(cells, ref, cfg):
    """One censored pass over a row, giving window sums S and D by cell."""
    shift = ref.bit_length() - 1
    width = len(cells)
    beat_means = [sum(cells[LANES * beat:LANES * beat + LANES]) >> 2
                  for beat in range(PRIME_CELLS // LANES)]
    mean0 = min(beat_means)
    darkest = beat_means.index(mean0)
    dev0 = sum(abs(value - mean0)
               for value in cells[LANES * darkest:LANES * darkest + LANES]) >> 2
    accepted = [0] * width
    deviation = [0] * width
    level_sum = [None] * width
    dev_sum = [None] * width
    run = 0
    reprime = 0
    for j in range(width):
        end = 4 * ((j >> 2) - CENSOR_LAG_BEATS) + 3
        if end < ref - 1:
            mean, mean_dev = mean0, dev0
        else:
            mean, mean_dev = level_sum[end] >> shift, dev_sum[end] >> shift
        value = cells[j]
        if reprime > 0:
            accepted[j], deviation[j] = value, abs(value - mean)
            reprime -= 1
            run = 0
        elif value > scale(mean, cfg.censor):
            accepted[j], deviation[j] = mean, mean_dev
            STATS["censored"] += 1
            run += 1
            if run > REPRIME_RUN:
                STATS["reprimed"] += 1
                reprime = ref
                run = 0
        else:
            accepted[j], deviation[j] = value, abs(value - mean)
            run = 0
        if j >= ref - 1:
            level_sum[j] = sum(accepted[j - ref + 1:j + 1])
            dev_sum[j] = sum(deviation[j - ref + 1:j + 1])
    return level_sum, dev_sum


def detect_frame(frame, number):
    """Entries of one numbered frame: SOF, peaks in raster order, EOF.

    A broken frame keeps its programmed height for the border flag.
    """
    cfg = frame.cfg
    width = cfg.width
    kept = len(frame.rows)
    ref = 16 if cfg.ref16 else 8
    shift = ref.bit_length() - 1
    guard = cfg.guard

    def raw_row(rows, index):
        return [code for beat in rows[index] for code in beat]

    raw = [raw_row(frame.rows, y) for y in range(kept)]
    below = [code for beat in frame.line for code in beat] if frame.broken or frame.aborted else []
    below = below + [0] * (width - len(below))

    def to_pixel(code):
        return max(code - cfg.black, 0)

    pixels = [[to_pixel(code) for code in row] for row in raw]
    pixels_below = [to_pixel(code) for code in below]

    def pix(x, y):
        if x < 0 or x >= width or y < 0:
            return 0
        if y < kept:
            return pixels[y][x]
        if y == kept:
            return pixels_below[x]
        return 0

    peaks = []
    for y in range(kept):
        cells = [pix(x, y - 1) + pix(x, y) + pix(x, y + 1) for x in range(width)]
        level_sum, dev_sum = window_pass(cells, ref, cfg)
        for x in range(width):
            lead_ok = x + guard + ref <= width - 1
            lag_ok = x - guard - ref >= 0
            if lead_ok:
                lead_level, lead_dev = level_sum[x + guard + ref], dev_sum[x + guard + ref]
                lead_mean = lead_level >> shift
            if lag_ok:
                lag_level, lag_dev = level_sum[x - guard - 1], dev_sum[x - guard - 1]
                lag_mean = lag_level >> shift
            value = cells[x]
            if lead_ok and lag_ok:
                if lead_mean > scale(lag_mean, cfg.edge) or lag_mean > scale(lead_mean, cfg.edge):
                    STATS["edge"] += 1
                    if abs(value - lead_mean) < abs(value - lag_mean):
                        background, mad = lead_mean, lead_dev >> shift
                    else:
                        background, mad = lag_mean, lag_dev >> shift
                else:
                    background = (lead_level + lag_level) >> (shift + 1)
                    mad = (lead_dev + lag_dev) >> (shift + 1)
            elif lead_ok:
                STATS["one_half"] += 1
                background, mad = lead_mean, lead_dev >> shift
            else:
                background, mad = lag_mean, lag_dev >> shift
            centre = pix(x, y)
            if not (value > background + scale(mad, cfg.k) and centre >= cfg.min_amp):
                continue
            earlier = [pix(x - 1, y - 1), pix(x, y - 1), pix(x + 1, y - 1), pix(x - 1, y)]
            later = [pix(x + 1, y), pix(x - 1, y + 1), pix(x, y + 1), pix(x + 1, y + 1)]
            if not (all(centre > n for n in earlier) and all(centre >= n for n in later)):
                continue
            cross = [centre, pix(x - 1, y), pix(x + 1, y), pix(x, y - 1), pix(x, y + 1)]
            border = x == 0 or x == width - 1 or y == 0 or y == cfg.height - 1
            peaks.append(dict(x=x, y=y, cross=cross, sat=int(raw[y][x] == PIX_MAX),
                              border=int(border)))

    entries = [(KIND_SOF, pack_frame_ctx(number, cfg))]
    entries += [(KIND_PEAK, pack_peak(peak)) for peak in peaks]
    truncated = int(kept - 1 != cfg.height - 1)
    entries.append((KIND_EOF, truncated << 20))
    return entries, peaks


def pack_frame_ctx(number, cfg):
    value = number & 0xFFFFFF
    value = (value << 11) | cfg.width
    value = (value << 11) | cfg.height
    value = (value << 26) | cfg.link_bits()
    return value


def pack_peak(peak):
    value = peak["x"]
    value = (value << 10) | peak["y"]
    for index in reversed(range(5)):
        value = (value << 10) | peak["cross"][index]
    value = (value << 1) | peak["sat"]
    value = (value << 1) | peak["border"]
    return value


def pack_entry(kind, payload):
    return (kind << 73) | payload


def expected_entries(events):
    """Every entry of a beat stream in order, plus frame and error counts.

    A reset ends a segment, written as ("reset", 0). Entries of a segment
    that had not left when the reset came are lost, so only a prefix of each
    segment before a reset is certain. A frame cut by reset lists the peaks of
    every row it received and no EOF entry.
    """
    frames, errors = frame_stream(events)
    entries = []
    number = 0
    numbered = 0
    peak_count = 0
    for frame in frames:
        if frame == "reset":
            entries.append(("reset", 0))
            number = 0
            continue
        if frame == "stop":
            entries.append((KIND_STOP, 0))
            continue
        if not frame.rows:
            continue
        frame_entries, peaks = detect_frame(frame, number)
        if frame.aborted:
            frame_entries = frame_entries[:-1]
        entries += frame_entries
        peak_count += len(peaks)
        number += 1
        numbered += 1
    return entries, numbered, errors, peak_count
