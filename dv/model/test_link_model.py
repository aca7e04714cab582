#!/usr/bin/env python3
# Linking model tests

import importlib.util
import os
import random
import sys
import time
import unittest
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import apv_records as rec  # noqa: E402
from apv_link_model import (  # noqa: E402
    KEY_NO_MATCH,
    LinkModel,
    LinkSettings,
    StoredFrame,
    radius_squared,
    run_linking,
)

DEFAULT_LINK = {"r1": 0x14, "r2": 0x0A, "rb": 0x22, "max_cand": 4, "gap": 1}
WIDTH = 128
HEIGHT = 64


def pixels(value):
    return int(round(value * 32))


def frame_result(number, points, link=None, width=WIDTH, height=HEIGHT, fifo_drops=0, cap_drops=0):
    """Build a front-end frame result from (x, y) pixel points, amplitude 100 plus index."""
    rows = [[pixels(x), pixels(y), 100 + index, 0, 0] for index, (x, y) in enumerate(points)]
    particles = np.array(rows, dtype=np.int64).reshape(-1, 5)
    fields = dict(
        number=number,
        width=width,
        height=height,
        kept_rows=height,
        truncated=False,
        link=dict(link or DEFAULT_LINK),
        fifo_drops=fifo_drops,
        cap_drops=cap_drops,
        peaks=[],
        particles=particles,
    )
    # Build the front end's own dataclass when it is importable, so a field mismatch shows here
    if importlib.util.find_spec("apv_front_model") is not None:
        from apv_front_model import FrameResult

        return FrameResult(**fields)
    return SimpleNamespace(**fields)


def decoded(records):
    return [rec.decode(beat0, beat1) for beat0, beat1 in records]


def point_records(records):
    return [(r.name, r.frame, r.track_id, r.x, r.y, r.age) for r in decoded(records) if r.rtype != rec.REC_EOB]


def eobs(records):
    return [r for r in decoded(records) if r.rtype == rec.REC_EOB]


class RecordFormat(unittest.TestCase):
    def test_round_trip(self):
        beat0, beat1 = rec.encode_trk(0x123456, rec.make_id(5, 412), 19757, 2821, 731, 57, rec.FLAG_SATURATED)
        self.assertEqual(beat0, 0x1212345600000000 | (5 << 13) | 412)
        record = rec.decode(beat0, beat1)
        self.assertEqual((record.name, record.frame, record.slot, record.generation), ("TRK", 0x123456, 412, 5))
        self.assertEqual((record.x, record.y, record.amp, record.age, record.flags), (19757, 2821, 731, 57, 2))
        self.assertIn("x=617.406", rec.format_record(record))

    def test_eob_fields(self):
        beat0, beat1 = rec.encode_eob(7, rec.EOB_STOP, 70000, 3, 10, 2, 1, 13)
        self.assertEqual(beat0, 0x4400_0007_FFFF_0003)
        self.assertEqual(beat1, (10 << 48) | (2 << 32) | (1 << 16) | 13)

    def test_frame_wraps(self):
        record = rec.decode(*rec.encode_end((1 << 24) + 3, 1, 0, 0, 9, rec.END_LOST))
        self.assertEqual((record.frame, record.flags, record.amp), (3, rec.END_LOST, 0))

    def test_field_overflow(self):
        with self.assertRaises(ValueError):
            rec.encode_trk(0, 1, 1 << 16, 0, 0, 0)


class Geometry(unittest.TestCase):
    def test_radius_squared(self):
        self.assertEqual(radius_squared(0x14), 192**2)
        self.assertEqual(radius_squared(0x0A), 80**2)
        self.assertEqual(radius_squared(0x22), 640**2)
        self.assertEqual(radius_squared(0x17), 240**2)
        self.assertEqual(radius_squared(0x27), 960**2)
        self.assertEqual(radius_squared(0x78), 16**2)
        self.assertEqual(radius_squared(0x40), 0)

    def test_corrections(self):
        settings = LinkSettings.from_fields({"r1": 0x20, "r2": 0x18, "rb": 0x28, "max_cand": 0, "gap": 3})
        self.assertEqual((settings.r1_sq, settings.r2_sq), (240**2, 240**2))
        self.assertEqual((settings.rb_sq, settings.max_cand), (960**2, 1))
        self.assertEqual(LinkSettings.from_fields(dict(DEFAULT_LINK, max_cand=7)).max_cand, 4)

    def test_walk_order(self):
        # Bins (1,1), (0,0) twice, (2,1) and (1,0), given out of walk order
        points = [(20, 20), (3, 3), (5, 7), (40, 18), (17.9, 2)]
        frame = StoredFrame(0, WIDTH, HEIGHT, frame_result(0, points).particles)
        self.assertEqual(frame.walk_order(), [2, 1, 4, 0, 3])

    def test_search_matches_brute_force(self):
        generator = np.random.default_rng(2024)
        table = np.zeros((400, 5), dtype=np.int64)
        table[:, 0] = generator.integers(0, 32 * (WIDTH - 1) + 1, 400)
        table[:, 1] = generator.integers(0, 32 * (HEIGHT - 1) + 1, 400)
        frame = StoredFrame(0, WIDTH, HEIGHT, table)
        for _ in range(300):
            qx = int(generator.integers(-400, 32 * WIDTH + 400))
            qy = int(generator.integers(-400, 32 * HEIGHT + 400))
            rsq = int(generator.integers(0, 1000**2))
            distances = (table[:, 0] - qx) ** 2 + (table[:, 1] - qy) ** 2
            expected = sorted((int(d), int(i)) for i, d in enumerate(distances) if d <= rsq)
            self.assertEqual(sorted(frame.within(qx, qy, rsq)), expected)


class ConstantVelocity(unittest.TestCase):
    def test_single_particle(self):
        frames = [frame_result(f, [(10 + 3 * f, 20 + 1.5 * f)]) for f in range(6)]
        records = run_linking(frames)
        self.assertEqual(
            point_records(records),
            [
                ("NEW", 0, 0, 320, 640, 0),
                ("TRK", 1, 0, 416, 688, 1),
                ("TRK", 2, 0, 512, 736, 2),
                ("TRK", 3, 0, 608, 784, 3),
                ("TRK", 4, 0, 704, 832, 4),
            ],
        )
        self.assertEqual([(e.frame, e.trk, e.new, e.end, e.stored, e.link_drops) for e in eobs(records)],
                         [(1, 1, 1, 0, 1, 0), (2, 1, 0, 0, 1, 0), (3, 1, 0, 0, 1, 0), (4, 1, 0, 0, 1, 0)])
        self.assertEqual(len(records), 9)

    def test_record_order_and_flags(self):
        # A saturated fallback particle keeps its flags on NEW and TRK
        frames = [frame_result(f, [(10 + 3 * f, 20)]) for f in range(3)]
        for frame in frames:
            frame.particles[:, 3:5] = 1
        beats = run_linking(frames)
        self.assertEqual([r.flags for r in decoded(beats)], [3, 3, 0])
        self.assertEqual([r.amp for r in decoded(beats)[:2]], [100, 100])

    def test_detect_drops_and_batch_frame(self):
        frames = [frame_result(f, [], fifo_drops=f, cap_drops=70000 * (f == 2)) for f in range(4)]
        batches = eobs(run_linking(frames))
        self.assertEqual([(e.frame, e.detect_drops) for e in batches], [(1, 1), (2, 65535)])

    def test_orphans_without_continuation_are_dropped(self):
        # Two static particles in frames 0 and 1 only, so no birth passes the frame k+2 check
        frames = [frame_result(0, [(30, 30), (90, 30)]), frame_result(1, [(30, 30), (90, 30)]), frame_result(2, [])]
        frames.append(frame_result(3, []))
        records = run_linking(frames)
        self.assertEqual(point_records(records), [])
        self.assertEqual([(e.frame, e.link_drops, e.stored) for e in eobs(records)], [(1, 2, 2), (2, 2, 0)])


class ClaimRounds(unittest.TestCase):
    def claims(self, lists, seed=None):
        model = LinkModel(16, claim_order_seed=seed)
        return model.claim_rounds(sorted(lists), lists)

    def test_collision_is_order_independent(self):
        # Tracks 3 and 5 both rank particle 7 first, 5 has the lower key
        lists = {3: [(40, 7), (90, 2)], 5: [(10, 7), (50, 1)]}
        expected = {5: 7, 3: 2}
        for seed in range(20):
            self.assertEqual(self.claims(lists, seed), expected)

    def test_equal_keys_go_to_lower_slot(self):
        lists = {6: [(10, 4)], 2: [(10, 4)]}
        for seed in range(10):
            self.assertEqual(self.claims(lists, seed), {2: 4})

    def test_eviction_chain_into_round_three(self):
        # Round 1: 1 beats 0 on particle 10, 2 takes 11 and 3 takes 12.
        # Round 2: 0 moves to 11 and evicts 2. Round 3: 2 moves to 12 and evicts 3.
        lists = {
            0: [(10, 10), (20, 11), (99, 13)],
            1: [(5, 10)],
            2: [(30, 11), (40, 12)],
            3: [(50, 12), (60, 14)],
        }
        for seed in range(30):
            self.assertEqual(self.claims(lists, seed), {0: 11, 1: 10, 2: 12})

    def test_fourth_candidate_is_never_claimed(self):
        # Track 2 loses in every round and never reaches particle 23
        lists = {0: [(1, 20)], 1: [(1, 21)], 3: [(1, 22)], 2: [(5, 20), (5, 21), (5, 22), (5, 23)]}
        for seed in range(10):
            self.assertEqual(self.claims(lists, seed), {0: 20, 1: 21, 3: 22})

    def test_round_three_eviction_leaves_nothing(self):
        lists = {0: [(9, 30), (3, 32)], 1: [(1, 31), (2, 30)], 2: [(0, 31)], 3: [(5, 32), (1, 30)]}
        # Round 1: 1 loses 31 to 2. Round 2: 1 evicts 0 from 30. Round 3: 0 evicts 3, which stays empty.
        for seed in range(10):
            self.assertEqual(self.claims(lists, seed), {1: 30, 2: 31, 0: 32})

    def test_random_lists_match_round_winners(self):
        generator = random.Random(77)
        for case in range(300):
            tracks = generator.randint(1, 12)
            particles = generator.randint(1, 8)
            lists = {}
            for slot in generator.sample(range(40), tracks):
                chosen = generator.sample(range(particles), generator.randint(0, min(4, particles)))
                lists[slot] = sorted((generator.randint(0, 6), particle) for particle in chosen)
            reference = reference_rounds(lists)
            for seed in range(4):
                self.assertEqual(self.claims(lists, seed * 1000 + case), reference, f"case {case}")


def reference_rounds(lists):
    """Round outcome computed per particle as the smallest (key, slot), with no claim order."""
    holder = {}
    rank = {}
    pending = set(lists)
    for round_number in (1, 2, 3):
        claims = {}
        for slot in pending:
            wanted = rank.get(slot, -1) + 1
            if wanted < len(lists[slot]):
                rank[slot] = wanted
                key, particle = lists[slot][wanted]
                claims.setdefault(particle, []).append((key, slot))
        losers = set()
        for particle, contenders in claims.items():
            if particle in holder:
                contenders.append(holder[particle])
            winner = min(contenders)
            holder[particle] = winner
            losers.update(entry[1] for entry in contenders if entry != winner)
        pending = losers if round_number < 3 else set()
    return {slot: particle for particle, (_, slot) in holder.items()}


class LinkingScenes(unittest.TestCase):
    def test_collision_in_scene(self):
        # Both tracks rank (32, 24) first in frame 3, the lower key wins it and the other takes its second
        link = dict(DEFAULT_LINK, max_cand=2)
        frames = [
            frame_result(0, [(20, 20), (20, 30)], link),
            frame_result(1, [(24, 20), (24, 30)], link),
            frame_result(2, [(28, 20), (28, 30)], link),
            frame_result(3, [(32, 24), (32, 27.5)], link),
            frame_result(4, [(36, 32), (36, 13)], link),
            frame_result(5, [], link),
        ]
        for seed in (None, 1, 2, 3):
            model = LinkModel(claim_order_seed=seed)
            records = run_linking(frames, model=model)
            self.assertEqual(point_records(records), point_records(run_linking(frames)))
        trk = [(r.frame, r.track_id, r.y) for r in decoded(records) if r.name == "TRK" and r.frame == 3]
        self.assertEqual(sorted(trk), [(3, 0, 880), (3, 1, 768)])

    def test_coast_then_end(self):
        link = dict(DEFAULT_LINK, gap=2)
        points = {f: [(10 + 4 * f, 30 - 2 * f)] for f in range(4)}
        frames = [frame_result(f, points.get(f, []), link) for f in range(10)]
        records = run_linking(frames)
        last_x, last_y = pixels(22), pixels(24)
        self.assertEqual(
            point_records(records),
            [
                ("NEW", 0, 0, pixels(10), pixels(30), 0),
                ("TRK", 1, 0, pixels(14), pixels(28), 1),
                ("TRK", 2, 0, pixels(18), pixels(26), 2),
                ("TRK", 3, 0, last_x, last_y, 3),
                ("END", 6, 0, last_x + 2 * 128, last_y - 2 * 64, 5),
            ],
        )
        batches = eobs(records)
        self.assertEqual([e.end for e in batches], [0, 0, 0, 0, 0, 1, 0, 0])
        ends = [r for r in decoded(records) if r.name == "END"]
        self.assertEqual((ends[0].flags, ends[0].amp), (rec.END_LOST, 0))

    def test_gap_zero_ends_at_once(self):
        points = {f: [(10 + 4 * f, 30)] for f in range(4)}
        frames = [frame_result(f, points.get(f, [])) for f in range(7)]
        link = dict(DEFAULT_LINK, gap=0)
        for frame in frames:
            frame.link = dict(link)
        ends = [r for r in decoded(run_linking(frames)) if r.name == "END"]
        self.assertEqual([(r.frame, r.x, r.age) for r in ends], [(4, pixels(22), 3)])

    def test_coast_clamps_to_frame(self):
        points = {f: [(WIDTH - 12 + 4 * f, 10)] for f in range(3)}
        link = dict(DEFAULT_LINK, gap=3)
        frames = [frame_result(f, points.get(f, []), link) for f in range(8)]
        ends = [r for r in decoded(run_linking(frames)) if r.name == "END"]
        self.assertEqual([(r.frame, r.x, r.y, r.age) for r in ends], [(6, 32 * (WIDTH - 1), pixels(10), 5)])

    def test_coast_ignores_kept_rows(self):
        # A broken frame keeps its programmed geometry, so the coast is not clamped to the kept rows
        points = {f: [(60, 40 + 4 * f)] for f in range(3)}
        frames = [frame_result(f, points.get(f, [])) for f in range(6)]
        frames[3].kept_rows = 40
        frames[3].truncated = True
        ends = [r for r in decoded(run_linking(frames)) if r.name == "END"]
        self.assertEqual([(r.frame, r.x, r.y, r.age) for r in ends], [(4, pixels(60), pixels(52), 3)])

    def test_velocity_saturates(self):
        # Births reach 30 pixels and r1 adds 7.5, so a 37 pixel step saturates the velocity
        link = {"r1": 0x17, "r2": 0x17, "rb": 0x27, "max_cand": 4, "gap": 1}
        points = [(5, 30), (35, 30), (72, 30), (110, 30)]
        frames = [frame_result(f, [point], link) for f, point in enumerate(points)]
        model = LinkModel()
        records = run_linking(frames, model=model)
        track = model.tracks[0]
        self.assertEqual((track.vx, track.vy, track.x), (1023, 0, pixels(72)))
        self.assertEqual(records[-2], rec.encode_trk(2, 0, pixels(72), pixels(30), 100, 2))

    def test_births_refused_when_table_full(self):
        lanes = [(10, 10), (10, 30), (10, 50)]
        frames = [frame_result(f, [(x + 3 * f, y) for x, y in lanes]) for f in range(4)]
        model = LinkModel(max_tracks=2)
        records = run_linking(frames, max_tracks=2, model=model)
        births = [r for r in decoded(records) if r.name == "NEW"]
        self.assertEqual([(r.track_id, r.y) for r in births], [(0, pixels(10)), (1, pixels(30))])
        self.assertEqual([(e.new, e.trk, e.link_drops) for e in eobs(records)], [(2, 2, 1), (0, 2, 1)])
        self.assertEqual(model.stats["drop_table"], 2)

    def test_birth_orphan_taken_by_earlier_birth(self):
        # Two frame-1 particles share their nearest orphan, the first in walk order takes it
        frames = [
            frame_result(0, [(20, 20), (20, 27)]),
            frame_result(1, [(23, 21), (23, 22)]),
            frame_result(2, [(26, 22), (26, 24), (26, 17)]),
        ]
        records = decoded(run_linking(frames))
        pairs = [(r.name, r.track_id, r.y) for r in records if r.rtype != rec.REC_EOB]
        self.assertEqual(pairs, [("NEW", 0, 640), ("TRK", 0, 704), ("NEW", 1, 864), ("TRK", 1, 672)])

    def test_ids_and_generations(self):
        # Two tracks end together, the free list hands out the higher slot first
        first = {f: [(10 + 3 * f, 10), (10 + 3 * f, 40)] for f in range(3)}
        later = {f: [(60 + 2 * f, 20), (60 + 2 * f, 50), (100 - 2 * f, 35)] for f in range(5, 9)}
        points = {**first, **later}
        link = dict(DEFAULT_LINK, gap=0)
        frames = [frame_result(f, points.get(f, []), link) for f in range(10)]
        records = decoded(run_linking(frames))
        ends = [(r.frame, r.slot, r.generation) for r in records if r.name == "END"]
        self.assertEqual(ends, [(3, 0, 0), (3, 1, 0)])
        news = [(r.frame, r.slot, r.generation, r.y) for r in records if r.name == "NEW"]
        self.assertEqual(news, [(0, 0, 0, 320), (0, 1, 0, 1280), (5, 1, 1, 640), (5, 0, 1, 1120), (5, 2, 0, 1600)])
        self.assertEqual(records[-2].track_id, rec.make_id(0, 2))

    def test_generation_wraps(self):
        model = LinkModel(max_tracks=4)
        seen = []
        for _ in range(258):
            slot = model.allocate()
            seen.append(model.track_id(slot))
            model.release(slot)
        self.assertEqual(seen[:2], [0, 8192])
        self.assertEqual(seen[255:], [255 * 8192, 0, 8192])

    def test_stop_links_to_the_end(self):
        frames = [frame_result(f, [(10 + 3 * f, 20)]) for f in range(4)]
        for frame in frames:
            frame.run = 0
        frames[-1].stop_after = True
        records = decoded(run_linking(frames))
        self.assertEqual([r.frame for r in records if r.rtype == rec.REC_EOB], [1, 2, 3, 4])
        last = records[-2:]
        self.assertEqual((last[0].name, last[0].flags, last[0].frame, last[0].age), ("END", rec.END_STOP, 4, 4))
        self.assertEqual((last[1].flags, last[1].end, last[1].stored), (rec.EOB_STOP, 1, 0))

    def test_restart_reuses_slots_from_the_top(self):
        frames = [frame_result(f, [(10 + 3 * f, 10), (10 + 3 * f, 40)]) for f in range(3)]
        frames += [frame_result(f, [(50 + 2 * f, 20)]) for f in range(3, 6)]
        for frame in frames:
            frame.run = int(frame.number >= 3)
        records = decoded(run_linking(frames))
        stops = [(r.frame, r.slot) for r in records if r.name == "END"]
        self.assertEqual(stops, [(3, 0), (3, 1)])
        self.assertEqual([r.frame for r in records if r.rtype == rec.REC_EOB], [1, 2, 3, 4])
        births = [(r.frame, r.slot, r.generation) for r in records if r.name == "NEW"]
        self.assertEqual(births[-1], (3, 1, 1))

    def test_age_saturates(self):
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.vx, track.vy, track.age = pixels(20), pixels(20), pixels(1), 0, 4094
        settings = LinkSettings.from_fields(DEFAULT_LINK)
        frames = [StoredFrame(f, WIDTH, HEIGHT, frame_result(f, [(20 + f, 20)]).particles) for f in range(4)]
        ages = []
        for k in range(1, 3):
            records = decoded(model.link(frames[k - 1], frames[k], frames[k + 1], settings))
            ages.append(records[0].age)
        self.assertEqual(ages, [4095, 4095])

    def test_unmatched_candidate_ranks_last(self):
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.vx, track.vy = pixels(20), pixels(20), pixels(2), 0
        frame1 = StoredFrame(1, WIDTH, HEIGHT, frame_result(1, [(22, 20), (23, 21), (22.5, 19)]).particles)
        frame2 = StoredFrame(2, WIDTH, HEIGHT, frame_result(2, [(26, 22.5)]).particles)
        ranked = model.ranked_candidates(slot, frame1, frame2, LinkSettings.from_fields(DEFAULT_LINK))
        self.assertEqual([index for _, index in ranked], [1, 0, 2])
        self.assertEqual(ranked[1][0], KEY_NO_MATCH)
        self.assertEqual(ranked[2][0], KEY_NO_MATCH + 16**2 + 32**2)


def random_scene(seed, frames, count, width=160, height=96):
    generator = np.random.default_rng(seed)
    position = generator.uniform(0, [width - 1, height - 1], (count, 2))
    velocity = generator.uniform(-4, 4, (count, 2))
    results = []
    for number in range(frames):
        # Jitter the motion and replace a few particles
        velocity += generator.normal(0, 0.7, velocity.shape)
        position += velocity
        replaced = generator.random(count) < 0.08
        position[replaced] = generator.uniform(0, [width - 1, height - 1], (int(replaced.sum()), 2))
        inside = (position[:, 0] >= 0) & (position[:, 0] <= width - 1)
        inside &= (position[:, 1] >= 0) & (position[:, 1] <= height - 1)
        position[~inside] = generator.uniform(0, [width - 1, height - 1], (int((~inside).sum()), 2))
        shown = generator.permutation(count)[: int(count * 0.95)]
        link = dict(DEFAULT_LINK, max_cand=int(generator.integers(1, 5)), gap=int(generator.integers(0, 4)))
        results.append(frame_result(number, position[shown].tolist(), link, width, height))
    return results


class Accounting(unittest.TestCase):
    def test_every_particle_leaves_once(self):
        for seed in range(6):
            frames = random_scene(seed, 12, 60)
            max_tracks = 40 if seed % 2 else 8192
            records = decoded(run_linking(frames, max_tracks=max_tracks))
            print(f"\n  seed {seed}: {len(records)} records", end="", flush=True)
            batches, batch = [], []
            for record in records:
                batch.append(record)
                if record.rtype == rec.REC_EOB:
                    batches.append(batch)
                    batch = []
            self.assertEqual(batch, [])
            self.assertEqual(len(batches), len(frames) - 2)

            live = {}
            for k, batch in enumerate(batches):
                eob = batch[-1]
                body = batch[:-1]
                kinds = [record.name for record in body]
                ends = kinds.count("END")
                # Check record order and counts
                self.assertEqual(kinds[:ends], ["END"] * ends)
                self.assertEqual((eob.frame, eob.end, eob.trk, eob.new), (k + 1, ends, kinds.count("TRK"), kinds.count("NEW")))
                for position, record in enumerate(body):
                    if record.name == "NEW":
                        self.assertEqual((body[position + 1].name, body[position + 1].track_id), ("TRK", record.track_id))
                        self.assertEqual((record.frame, record.age), (k, 0))
                # Check IDs against the set of live tracks
                for record in body[:ends]:
                    self.assertIn(record.track_id, live.values())
                    del live[record.slot]
                for record in body[ends:]:
                    if record.name == "NEW":
                        self.assertNotIn(record.slot, live)
                        live[record.slot] = record.track_id
                    self.assertEqual(live[record.slot], record.track_id)
                self.assertLessEqual(len(live), max_tracks)
                # Check one record per frame-(k+1) particle
                points = [(r.x, r.y) for r in body if r.name == "TRK"]
                self.assertEqual(len(points), len(set(points)))

            # Check the accounting rule of every frame with both batches
            for frame in range(1, len(frames) - 2):
                tracked = sum(r.name == "TRK" and r.frame == frame for r in batches[frame - 1])
                born = sum(r.name == "NEW" for r in batches[frame])
                self.assertEqual(tracked + born + batches[frame][-1].link_drops, len(frames[frame].particles))
        print(flush=True)


def brute_force_linking(frames, max_tracks):
    """Straight reading of the linking rules with whole-frame distance arrays and no bins."""
    tracks, generation, free, high_water, records = {}, {}, [], 0, []
    linked = [np.zeros(len(frame.particles), dtype=bool) for frame in frames]
    for k in range(len(frames) - 2):
        points = [frames[k + j].particles[:, :2].astype(np.int64) for j in range(3)]
        fields = frames[k + 2].link
        r1, r2, rb = (radius_squared(fields[name]) for name in ("r1", "r2", "rb"))

        def squared(table, x, y):
            return (table[:, 0] - x) ** 2 + (table[:, 1] - y) ** 2

        def hit(x, y):
            distance = squared(points[2], x, y)
            return int(distance.min()) if len(distance) and distance.min() <= r2 else None

        lists = {}
        for slot, (x, y, vx, vy, age, gap) in sorted(tracks.items()):
            distance = squared(points[1], x + vx, y + vy)
            kept = sorted((int(d), i) for i, d in enumerate(distance) if d <= r1)[: fields["max_cand"]]
            ranked = []
            for miss, index in kept:
                cx, cy = points[1][index]
                key = hit(3 * cx - 2 * x - vx, 3 * cy - 2 * y - vy)
                ranked.append((65536 + miss if key is None else key, index))
            lists[slot] = sorted(ranked)
        held = reference_rounds(lists)

        width, height = frames[k + 1].width, frames[k + 1].height
        trk = new = end = 0
        for slot in sorted(tracks):
            if slot in held:
                continue
            x, y, vx, vy, age, gap = tracks[slot]
            if gap < fields["gap"]:
                x = min(max(x + vx, 0), 32 * (width - 1))
                y = min(max(y + vy, 0), 32 * (height - 1))
                tracks[slot] = (x, y, vx, vy, min(age + 1, 4095), gap + 1)
            else:
                records.append(rec.encode_end(k + 1, generation[slot] * 8192 + slot, x, y, age, 1))
                del tracks[slot]
                free.append(slot)
                end += 1

        holders = {particle: slot for slot, particle in held.items()}
        order = sorted(range(len(points[1])), key=lambda i: (points[1][i][1] >> 9, points[1][i][0] >> 9, -i))
        for index in order:
            cx, cy = (int(value) for value in points[1][index])
            particle = frames[k + 1].particles[index]
            flags = int(particle[3]) * 2 + int(particle[4])
            if index in holders:
                slot = holders[index]
                x, y, vx, vy, age, gap = tracks[slot]
                velocity = (min(max(cx - x, -1023), 1023), min(max(cy - y, -1023), 1023))
                tracks[slot] = (cx, cy, *velocity, min(age + 1, 4095), 0)
                records.append(rec.encode_trk(k + 1, generation[slot] * 8192 + slot, cx, cy, int(particle[2]), min(age + 1, 4095), flags))
                linked[k + 1][index] = True
                trk += 1
                continue
            distance = squared(points[0], cx, cy)
            options = sorted((int(d), i) for i, d in enumerate(distance) if d <= rb and not linked[k][i])
            orphan = next((i for _, i in options if hit(2 * cx - points[0][i][0], 2 * cy - points[0][i][1]) is not None), None)
            if orphan is None or (not free and high_water == max_tracks):
                continue
            if free:
                slot = free.pop()
                generation[slot] = (generation[slot] + 1) % 256
            else:
                slot, high_water = high_water, high_water + 1
                generation[slot] = 0
            ox, oy = (int(value) for value in points[0][orphan])
            source = frames[k].particles[orphan]
            tracks[slot] = (cx, cy, cx - ox, cy - oy, 1, 0)
            records.append(rec.encode_new(k, generation[slot] * 8192 + slot, ox, oy, int(source[2]), int(source[3]) * 2 + int(source[4])))
            records.append(rec.encode_trk(k + 1, generation[slot] * 8192 + slot, cx, cy, int(particle[2]), 1, flags))
            linked[k][orphan] = linked[k + 1][index] = True
            trk += 1
            new += 1

        drops = int((~linked[k]).sum())
        detect = frames[k + 1].fifo_drops + frames[k + 1].cap_drops
        records.append(rec.encode_eob(k + 1, 0, detect, drops, trk, new, end, len(points[1])))
    return records


class BruteForce(unittest.TestCase):
    def test_same_records(self):
        for seed in range(8):
            frames = random_scene(100 + seed, 10, 80, width=200, height=120)
            max_tracks = 50 if seed % 3 == 0 else 8192
            expected = brute_force_linking(frames, max_tracks)
            self.assertEqual(run_linking(frames, max_tracks=max_tracks), expected, f"seed {100 + seed}")
            print(f"\n  seed {100 + seed}: {len(expected)} records agree", end="", flush=True)
        print(flush=True)


class LinkMetrics(unittest.TestCase):
    def test_counts_and_wrong_links(self):
        import tempfile

        from link_metrics import TruthFrames, measure

        # Three particles in parallel lanes, then swap two identities in frame 3
        frames, rows = [], []
        for number in range(6):
            points = [(10 + 3 * number, 10 + 20 * lane) for lane in range(3)]
            frames.append(frame_result(number, points))
            for lane, (x, y) in enumerate(points):
                ident = {0: 1, 1: 0}.get(lane, lane) if number == 3 else lane
                rows.append((number, ident, x + 0.2, y - 0.1))
        table = np.array(rows)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "truth.npz")
            np.savez(path, frame=table[:, 0].astype(int), id=table[:, 1].astype(int), x=table[:, 2], y=table[:, 3])
            truth = TruthFrames(path)
        messages = []
        counts, wrong = measure(truth, run_linking(frames), 1.0, report=messages.append)
        self.assertEqual((counts["links"], counts["correct"], counts["wrong"]), (12, 8, 4))
        self.assertEqual(sorted(wrong)[:2], [(3, 0, 0, 1), (3, 1, 1, 0)])
        self.assertEqual(len(messages), 4)


class Speed(unittest.TestCase):
    def test_full_table(self):
        generator = np.random.default_rng(8192)
        start = np.stack([generator.uniform(30, 1250, 8192), generator.uniform(30, 994, 8192)], 1)
        velocity = generator.uniform(-6, 6, (8192, 2))
        frames = []
        for number in range(4):
            points = np.clip(start + number * velocity, 0, [1279, 1023])
            frames.append(frame_result(number, points.tolist(), width=1280, height=1024))
        model = LinkModel()
        began = time.monotonic()
        run_linking(frames, model=model)
        elapsed = time.monotonic() - began
        print(f"\n  two linkings of 8192 particles: {elapsed:.2f} s, {model.batches[-1]['live_tracks']} live tracks",
              flush=True)
        self.assertGreater(model.batches[-1]["live_tracks"], 7000)
        self.assertLess(elapsed, 60)


if __name__ == "__main__":
    unittest.main(verbosity=2)
