# Arua-PTV linking model

import math
import random
from dataclasses import dataclass

import numpy as np

import apv_records as rec

BIN_SHIFT = 9
FRAME_MASK = (1 << 24) - 1
KEY_NO_MATCH = 1 << 20
KEY_ONE_POINT = 1 << 21
NEAR_LIMIT = 8
AGE_LIMIT = 4095
VELOCITY_LIMIT = 1023
GENERATION_COUNT = 256
ROUNDS = 3
RADIUS_LIMIT = 0x17
RB_LIMIT = 0x24


def float_factor(raw):
    mantissa = raw & 7
    exponent = (raw >> 3) & 0xF
    if exponent >= 8:
        exponent -= 16
    return mantissa, exponent


def radius_squared(raw):
    mantissa, exponent = float_factor(raw)
    base = (8 + mantissa) ** 2
    shift = 2 * exponent + 4
    return base << shift if shift >= 0 else base >> -shift


def corrected_radius(raw):
    return RADIUS_LIMIT if float_factor(raw)[1] > 2 else raw & 0x7F


def corrected_rb(raw):
    mantissa, exponent = float_factor(raw)
    return RB_LIMIT if exponent > 4 or (exponent == 4 and mantissa > 4) else raw & 0x7F


@dataclass
class LinkSettings:
    r1_sq: int
    r2_sq: int
    rb_sq: int
    max_cand: int
    gap: int

    @classmethod
    def from_fields(cls, link):
        # Apply the register corrections again, they leave legal values unchanged
        max_cand = min(max(int(link["max_cand"]) & 7, 1), 4)
        return cls(
            r1_sq=radius_squared(corrected_radius(int(link["r1"]))),
            r2_sq=radius_squared(corrected_radius(int(link["r2"]))),
            rb_sq=radius_squared(corrected_rb(int(link["rb"]))),
            max_cand=max_cand,
            gap=int(link["gap"]) & 3,
        )


def saturate(value, limit):
    return max(-limit, min(limit, value))


class StoredFrame:
    """Particles of one frame as the store holds them."""

    def __init__(self, number, width, height, particles, detect_drops=0):
        table = np.asarray(particles, dtype=np.int64).reshape(-1, 5)
        self.number = number & FRAME_MASK
        self.width = int(width)
        self.height = int(height)
        self.detect_drops = int(detect_drops)
        self.x = table[:, 0].tolist()
        self.y = table[:, 1].tolist()
        self.amp = table[:, 2].tolist()
        self.flags = [
            (rec.FLAG_SATURATED if sat else 0) | (rec.FLAG_FALLBACK if fallback else 0)
            for sat, fallback in zip(table[:, 3].tolist(), table[:, 4].tolist())
        ]
        self.count = len(self.x)
        self.bins_x = -(-self.width // 16)
        self.bins_y = -(-self.height // 16)

        # Build bin lists, highest index first as the store pushes on the front
        self.bins = {}
        for index in range(self.count - 1, -1, -1):
            x, y = self.x[index], self.y[index]
            key = (x >> BIN_SHIFT, y >> BIN_SHIFT)
            if not (0 <= key[0] < self.bins_x and 0 <= key[1] < self.bins_y):
                raise ValueError(
                    f"frame {number}: particle {index} at ({x}, {y}) lies outside "
                    f"the {self.width}x{self.height} geometry"
                )
            self.bins.setdefault(key, []).append((index, x, y))

    @classmethod
    def empty_like(cls, previous, number):
        return cls(number, previous.width, previous.height, np.zeros((0, 5), dtype=np.int64))

    def walk_order(self):
        order = []
        for bin_y in range(self.bins_y):
            for bin_x in range(self.bins_x):
                order.extend(entry[0] for entry in self.bins.get((bin_x, bin_y), ()))
        return order

    def within(self, qx, qy, rsq):
        """Return (dist2, index) of every particle within rsq of (qx, qy), unsorted."""
        reach = math.isqrt(rsq) + 1
        x_first = max((qx - reach) >> BIN_SHIFT, 0)
        x_last = min((qx + reach) >> BIN_SHIFT, self.bins_x - 1)
        y_first = max((qy - reach) >> BIN_SHIFT, 0)
        y_last = min((qy + reach) >> BIN_SHIFT, self.bins_y - 1)
        found = []
        for bin_y in range(y_first, y_last + 1):
            for bin_x in range(x_first, x_last + 1):
                for index, x, y in self.bins.get((bin_x, bin_y), ()):
                    distance = (x - qx) ** 2 + (y - qy) ** 2
                    if distance <= rsq:
                        found.append((distance, index))
        return found

    def nearest(self, qx, qy, rsq):
        found = self.within(qx, qy, rsq)
        return min(found)[0] if found else None

    def clamp(self, x, y):
        # Clamp to the programmed geometry, which a broken frame keeps although it has fewer rows
        return (
            max(0, min(32 * (self.width - 1), x)),
            max(0, min(32 * (self.height - 1), y)),
        )


@dataclass
class Track:
    x: int = 0
    y: int = 0
    vx: int = 0
    vy: int = 0
    age: int = 0
    gap: int = 0
    generation: int = 0
    one_point: bool = False
    valid: bool = False


def shuffled_order(seed):
    shuffle = random.Random(seed).shuffle

    def order(claims):
        shuffle(claims)
        return claims

    return order


class LinkModel:
    """Track table, the update-only pass of a run's first frame, and the phases of one linking.

    claim_order, when given, reorders the claims of each round (a list of slots) before they are
    applied; claim_order_seed shuffles them. The outcome must not depend on it.
    """

    def __init__(self, max_tracks=8192, claim_order_seed=None, claim_order=None):
        self.max_tracks = max_tracks
        self.tracks = [Track() for _ in range(max_tracks)]
        self.free = []
        self.high_water = 0
        if claim_order is None and claim_order_seed is not None:
            claim_order = shuffled_order(claim_order_seed)
        self.claim_order = claim_order
        self.batches = []
        self.stats = {"born": 0, "ended": 0, "drop_link": 0, "drop_table": 0, "acct_lost": 0}

    def track_id(self, slot):
        return rec.make_id(self.tracks[slot].generation, slot)

    def live_slots(self):
        return [slot for slot in range(self.high_water) if self.tracks[slot].valid]

    def allocate(self):
        if self.free:
            slot = self.free.pop()
            self.tracks[slot].generation = (self.tracks[slot].generation + 1) % GENERATION_COUNT
        elif self.high_water < self.max_tracks:
            slot = self.high_water
            self.high_water += 1
            self.tracks[slot].generation = 0
        else:
            return None
        self.tracks[slot].valid = True
        return slot

    def release(self, slot):
        self.tracks[slot].valid = False
        self.free.append(slot)

    # Searches

    def ranked_candidates(self, slot, frame1, frame2, settings):
        track = self.tracks[slot]
        if track.one_point:
            return self.one_point_candidates(track, frame1, frame2, settings)
        return self.established_candidates(track, frame1, frame2, settings)

    def established_candidates(self, track, frame1, frame2, settings):
        q1x = track.x + track.vx
        q1y = track.y + track.vy

        # Keep the max_cand nearest frame k+1 particles within r1
        kept = sorted(frame1.within(q1x, q1y, settings.r1_sq))[: settings.max_cand]

        # Rank them by the frame k+2 miss, unmatched ones after all matched ones
        ranked = []
        for miss1, index in kept:
            cx, cy = frame1.x[index], frame1.y[index]
            q2x = 3 * cx - 2 * track.x - track.vx
            q2y = 3 * cy - 2 * track.y - track.vy
            miss2 = frame2.nearest(q2x, q2y, settings.r2_sq)
            key = miss2 if miss2 is not None else KEY_NO_MATCH + miss1
            ranked.append((key, index))
        ranked.sort()
        return ranked

    def one_point_candidates(self, track, frame1, frame2, settings):
        # Take the 8 nearest frame k+1 particles within rb, nearest first
        near = sorted(frame1.within(track.x, track.y, settings.rb_sq))[:NEAR_LIMIT]

        # Keep the first max_cand whose straight continuation lands within r2 in frame k+2
        ranked = []
        for _, index in near:
            cx, cy = frame1.x[index], frame1.y[index]
            miss = frame2.nearest(2 * cx - track.x, 2 * cy - track.y, settings.r2_sq)
            if miss is None:
                continue
            ranked.append((KEY_ONE_POINT + miss, index))
            if len(ranked) == settings.max_cand:
                break

        # Rank them by the continuation miss
        ranked.sort()
        return ranked

    # Claim rounds

    def claim_rounds(self, slots, lists):
        holder = {}
        held = {}
        last_rank = {}
        pending = list(slots)
        for round_number in range(1, ROUNDS + 1):
            claims = []
            for slot in pending:
                rank = last_rank[slot] + 1 if slot in last_rank else 0
                if rank < len(lists[slot]):
                    last_rank[slot] = rank
                    claims.append(slot)

            # Claim for established tracks first, as the search does
            claims.sort(key=lambda slot: (lists[slot][0][0] >= KEY_ONE_POINT, slot))
            if self.claim_order is not None:
                claims = list(self.claim_order(claims))

            # Apply claims, the lower (key, slot) keeps the particle
            retry = set()
            for slot in claims:
                key, particle = lists[slot][last_rank[slot]]
                current = holder.get(particle)
                if current is None or current > (key, slot):
                    if current is not None:
                        del held[current[1]]
                        retry.add(current[1])
                    holder[particle] = (key, slot)
                    held[slot] = particle
                else:
                    retry.add(slot)
            if round_number == ROUNDS:
                break
            pending = sorted(retry)
        return held

    # Passes

    def coast_and_end(self, slots, held, unheld, frame1, settings, records, counts):
        """End or coast every track that holds nothing, in slot order."""
        ends = [slot for slot in slots if slot not in held and self.ends_lost(slot, settings)]
        free = self.max_tracks - len(slots)

        # End just enough coasting tracks that every unheld particle finds a slot
        forced = max(unheld - free - len(ends), 0)
        for slot in slots:
            if slot in held:
                continue
            track = self.tracks[slot]
            ending = self.ends_lost(slot, settings)
            if not ending and forced:
                forced -= 1
                counts["forced"] += 1
                ending = True
            if ending:
                records.append(
                    rec.encode_end(frame1.number, self.track_id(slot), track.x, track.y, track.age, rec.END_LOST)
                )
                counts["end"] += 1
                self.release(slot)
            else:
                track.x, track.y = frame1.clamp(track.x + track.vx, track.y + track.vy)
                track.gap += 1
                track.age = min(track.age + 1, AGE_LIMIT)
                counts["coast"] += 1

    def ends_lost(self, slot, settings):
        track = self.tracks[slot]
        return track.one_point or track.gap >= settings.gap

    def update(self, frame1, held, records, counts):
        """Update held tracks and start one-point tracks in frame k+1 walk order."""
        holders = {particle: slot for slot, particle in held.items()}
        for index in frame1.walk_order():
            cx, cy = frame1.x[index], frame1.y[index]
            slot = holders.get(index)
            if slot is not None:
                track = self.tracks[slot]
                track.vx = saturate(cx - track.x, VELOCITY_LIMIT)
                track.vy = saturate(cy - track.y, VELOCITY_LIMIT)
                track.x, track.y = cx, cy
                track.gap = 0
                track.age = min(track.age + 1, AGE_LIMIT)
                track.one_point = False
                records.append(
                    rec.encode_trk(
                        frame1.number, self.track_id(slot), cx, cy, frame1.amp[index], track.age, frame1.flags[index]
                    )
                )
                counts["trk"] += 1
                continue

            slot = self.allocate()
            if slot is None:
                counts["refused"] += 1
                continue
            track = self.tracks[slot]
            track.x, track.y = cx, cy
            track.vx = track.vy = 0
            track.age = 0
            track.gap = 0
            track.one_point = True
            records.append(
                rec.encode_new(frame1.number, self.track_id(slot), cx, cy, frame1.amp[index], frame1.flags[index])
            )
            counts["new"] += 1

    def close_batch(self, frame1, records, counts, flags, first, live_at_start):
        link_drops = counts["refused"]
        records.append(
            rec.encode_eob(
                frame1.number,
                flags,
                frame1.detect_drops,
                link_drops,
                counts["trk"],
                counts["new"],
                counts["end"],
                frame1.count,
            )
        )
        self.stats["born"] += counts["new"]
        self.stats["ended"] += counts["end"]
        self.stats["drop_link"] += link_drops
        self.stats["drop_table"] += counts["refused"]
        self.batches.append(
            {
                "k": frame1.number - 1,
                "frame": frame1.number,
                "first": first,
                "records": len(records),
                "link_drops": link_drops,
                "live_at_start": live_at_start,
                "live_tracks": len(self.live_slots()),
                "stop": bool(flags & rec.EOB_STOP),
                **counts,
            }
        )
        return records

    @staticmethod
    def new_counts():
        return {"trk": 0, "new": 0, "end": 0, "coast": 0, "forced": 0, "refused": 0}

    def start_run(self, frame):
        """Update-only pass of a run's first frame, with its own batch."""
        records = []
        counts = self.new_counts()
        live_at_start = len(self.live_slots())
        self.update(frame, {}, records, counts)
        return self.close_batch(frame, records, counts, 0, True, live_at_start)

    def link(self, frame1, frame2, settings, stop=False):
        """Linking k on frames k+1 and k+2; stop makes it the last linking of a run."""
        records = []
        counts = self.new_counts()
        slots = self.live_slots()

        # Search and claim rounds, which the last linking of a run skips
        held = {}
        if not stop:
            lists = {slot: self.ranked_candidates(slot, frame1, frame2, settings) for slot in slots}
            held = self.claim_rounds(slots, lists)

        # Coast and end, then update
        unheld = 0 if stop else frame1.count - len(held)
        self.coast_and_end(slots, held, unheld, frame1, settings, records, counts)
        if not stop:
            self.update(frame1, held, records, counts)

        # End every track when the run stops after this linking
        flags = 0
        if stop:
            for slot in self.live_slots():
                track = self.tracks[slot]
                records.append(
                    rec.encode_end(frame1.number, self.track_id(slot), track.x, track.y, track.age, rec.END_STOP)
                )
                counts["end"] += 1
                self.release(slot)
            flags |= rec.EOB_STOP
        return self.close_batch(frame1, records, counts, flags, False, len(slots))


def _frame_store(frame):
    detect_drops = int(getattr(frame, "fifo_drops", 0)) + int(getattr(frame, "cap_drops", 0))
    return StoredFrame(frame.number, frame.width, frame.height, frame.particles, detect_drops)


def split_runs(frames):
    """Group frames into runs and note whether each run ends in a stop."""
    runs = []
    for frame in frames:
        run = getattr(frame, "run", None)
        if runs and runs[-1]["run"] == run:
            runs[-1]["frames"].append(frame)
        else:
            if runs:
                runs[-1]["stop"] = True
            runs.append({"run": run, "frames": [frame], "stop": False})
    if runs and getattr(runs[-1]["frames"][-1], "stop_after", False):
        runs[-1]["stop"] = True
    return runs


def run_linking(frames, max_tracks=8192, model=None):
    """Return the records of every batch that the frames close, in order.

    Each run opens with the update-only pass of its first frame and then has linking k for every
    frame k+2 that exists. A run that ends in a stop is linked to its last frame L with empty frames
    standing in for L+1 and L+2, and linking L ends every track. Deadlines and skipped linkings
    depend on cycle timing and are not modelled, so no record carries the late, skipped or
    counts-lost flag.
    """
    if model is None:
        model = LinkModel(max_tracks)
    records = []
    for run in split_runs(frames):
        stores = [_frame_store(frame) for frame in run["frames"]]
        settings = [LinkSettings.from_fields(frame.link) for frame in run["frames"]]
        for position in range(1, len(stores)):
            expected = (stores[position - 1].number + 1) & FRAME_MASK
            if stores[position].number != expected:
                raise ValueError(f"frame {stores[position].number} follows frame {stores[position - 1].number}")

        # Extend a stopped run with empty stand-in frames that use the LINK copy of frame L
        real = len(stores)
        if run["stop"]:
            for _ in range(2):
                stores.append(StoredFrame.empty_like(stores[-1], stores[-1].number + 1))
                settings.append(settings[real - 1])
        last_k = real - 1 if run["stop"] else real - 3

        records.extend(model.start_run(stores[0]))
        for position in range(last_k + 1):
            records.extend(
                model.link(
                    stores[position + 1],
                    stores[position + 2],
                    settings[position + 2],
                    stop=run["stop"] and position == last_k,
                )
            )
    return records
