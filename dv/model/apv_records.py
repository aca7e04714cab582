# Arua-PTV record format

from dataclasses import dataclass

REC_TRK = 1
REC_NEW = 2
REC_END = 3
REC_EOB = 4

TYPE_NAMES = {REC_TRK: "TRK", REC_NEW: "NEW", REC_END: "END", REC_EOB: "EOB"}

END_LOST = 1
END_LATE = 2
END_STOP = 3

END_REASONS = {END_LOST: "lost", END_LATE: "late", END_STOP: "stop"}

EOB_LATE = 1
EOB_SKIPPED = 2
EOB_STOP = 4
EOB_COUNTS_LOST = 8
EOB_FLAGS = ((EOB_LATE, "late"), (EOB_SKIPPED, "skipped"), (EOB_STOP, "stop"), (EOB_COUNTS_LOST, "counts_lost"))

FLAG_FALLBACK = 1
FLAG_SATURATED = 2

FRAME_MASK = (1 << 24) - 1
SLOT_BITS = 13
GENERATION_MASK = 0xFF
COUNT_LIMIT = 0xFFFF


def _field(value, width, name):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name}={value} does not fit in {width} bits")
    return value


def make_id(generation, slot):
    return (_field(generation, 8, "generation") << SLOT_BITS) | _field(slot, SLOT_BITS, "slot")


def split_id(track_id):
    return (track_id >> SLOT_BITS) & GENERATION_MASK, track_id & ((1 << SLOT_BITS) - 1)


def _beat0(rtype, flags, frame, low):
    return (
        (rtype << 60)
        | (_field(flags, 4, "flags") << 56)
        | ((frame & FRAME_MASK) << 32)
        | _field(low, 32, "id")
    )


def encode_point(rtype, flags, frame, track_id, x, y, amp, age):
    beat0 = _beat0(rtype, flags, frame, track_id)
    beat1 = (
        (_field(x, 16, "x") << 48)
        | (_field(y, 16, "y") << 32)
        | (_field(amp, 16, "amp") << 16)
        | _field(age, 16, "age")
    )
    return beat0, beat1


def encode_trk(frame, track_id, x, y, amp, age, flags=0):
    return encode_point(REC_TRK, flags, frame, track_id, x, y, amp, age)


def encode_new(frame, track_id, x, y, amp, flags=0):
    return encode_point(REC_NEW, flags, frame, track_id, x, y, amp, 0)


def encode_end(frame, track_id, x, y, age, reason):
    return encode_point(REC_END, reason, frame, track_id, x, y, 0, age)


def encode_eob(frame, flags, detect_drops, link_drops, trk, new, end, stored):
    low = (min(detect_drops, COUNT_LIMIT) << 16) | min(link_drops, COUNT_LIMIT)
    beat0 = _beat0(REC_EOB, flags, frame, low)
    beat1 = (
        (_field(trk, 16, "trk") << 48)
        | (_field(new, 16, "new") << 32)
        | (_field(end, 16, "end") << 16)
        | _field(stored, 16, "stored")
    )
    return beat0, beat1


@dataclass
class Record:
    rtype: int
    flags: int
    frame: int
    track_id: int = 0
    x: int = 0
    y: int = 0
    amp: int = 0
    age: int = 0
    detect_drops: int = 0
    link_drops: int = 0
    trk: int = 0
    new: int = 0
    end: int = 0
    stored: int = 0
    beat0: int = 0
    beat1: int = 0

    @property
    def name(self):
        return TYPE_NAMES.get(self.rtype, f"TYPE{self.rtype}")

    @property
    def generation(self):
        return split_id(self.track_id)[0]

    @property
    def slot(self):
        return split_id(self.track_id)[1]


def decode(beat0, beat1):
    rtype = (beat0 >> 60) & 0xF
    record = Record(
        rtype=rtype,
        flags=(beat0 >> 56) & 0xF,
        frame=(beat0 >> 32) & FRAME_MASK,
        beat0=beat0,
        beat1=beat1,
    )
    if rtype == REC_EOB:
        record.detect_drops = (beat0 >> 16) & 0xFFFF
        record.link_drops = beat0 & 0xFFFF
        record.trk = (beat1 >> 48) & 0xFFFF
        record.new = (beat1 >> 32) & 0xFFFF
        record.end = (beat1 >> 16) & 0xFFFF
        record.stored = beat1 & 0xFFFF
    else:
        record.track_id = beat0 & 0xFFFFFFFF
        record.x = (beat1 >> 48) & 0xFFFF
        record.y = (beat1 >> 32) & 0xFFFF
        record.amp = (beat1 >> 16) & 0xFFFF
        record.age = beat1 & 0xFFFF
    return record


def _position(value):
    text = f"{value / 32:.5f}".rstrip("0")
    return text.rstrip(".") if text.endswith(".") else text


def _flag_text(record):
    names = []
    if record.rtype == REC_EOB:
        for bit, name in EOB_FLAGS:
            if record.flags & bit:
                names.append(name)
        unknown = record.flags & ~(EOB_LATE | EOB_SKIPPED | EOB_STOP | EOB_COUNTS_LOST)
    else:
        for bit, name in ((FLAG_FALLBACK, "fallback"), (FLAG_SATURATED, "sat")):
            if record.flags & bit:
                names.append(name)
        unknown = record.flags & ~(FLAG_FALLBACK | FLAG_SATURATED)
    if unknown:
        names.append(f"0x{unknown:x}")
    return ",".join(names)


def format_record(record):
    if record.rtype == REC_EOB:
        text = (
            f"EOB f={record.frame} trk={record.trk} new={record.new} end={record.end}"
            f" stored={record.stored} detect_drops={record.detect_drops}"
            f" link_drops={record.link_drops}"
        )
        flags = _flag_text(record)
        if flags:
            text += f" flags={flags}"
        return text

    generation, slot = split_id(record.track_id)
    text = f"{record.name} id={record.track_id} (gen {generation} slot {slot}) f={record.frame}"
    text += f" x={_position(record.x)} y={_position(record.y)}"
    if record.rtype == REC_END:
        reason = END_REASONS.get(record.flags, f"0x{record.flags:x}")
        text += f" age={record.age} reason={reason}"
        if record.amp:
            text += f" amp={record.amp}"
    else:
        text += f" amp={record.amp}"
        if record.rtype != REC_NEW or record.age:
            text += f" age={record.age}"
        flags = _flag_text(record)
        if flags:
            text += f" flags={flags}"
    if record.rtype not in TYPE_NAMES or record.track_id >> 21:
        text += f" raw={record.beat0:016x}_{record.beat1:016x}"
    return text


def format_beats(beat0, beat1):
    return format_record(decode(beat0, beat1))


def record_line(beat0, beat1):
    return f"{beat0:016x} {beat1:016x}"


def parse_line(line):
    fields = line.split()
    if len(fields) != 2 or any(len(field) != 16 for field in fields):
        raise ValueError(f"not a record line: {line!r}")
    return int(fields[0], 16), int(fields[1], 16)


def read_records(path):
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip():
                continue
            try:
                records.append(parse_line(line))
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from None
    return records


def write_records(path, records):
    with open(path, "w") as handle:
        for beat0, beat1 in records:
            handle.write(record_line(beat0, beat1) + "\n")
