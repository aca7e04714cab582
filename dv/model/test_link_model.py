#!/usr/bin/env python3
# Linking model tests

import importlib.util
import itertools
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
    KEY_ONE_POINT,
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


def frame_result(number, points, link=None, width=WIDTH, height=HEIGHT, fifo_drops=0, cap_drops=0, run=0):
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
        run=run,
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


def batches_of(records):
    """Decoded records cut into batches, each ending with its EOB."""
    batches, batch = [], []
    for record in decoded(records):
        batch.append(record)
        if record.rtype == rec.REC_EOB:
            batches.append(batch)
            batch = []
    if batch:
        raise AssertionError(f"{len(batch)} records after the last EOB")
    return batches


def stored(number, points):
    return StoredFrame(number, WIDTH, HEIGHT, frame_result(number, points).particles)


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

    def test_counts_lost_flag(self):
        record = rec.decode(*rec.encode_eob(9, rec.EOB_COUNTS_LOST | rec.EOB_LATE, 0, 0, 0, 0, 0, 0))
        self.assertEqual(record.flags, 9)
        self.assertIn("flags=late,counts_lost", rec.format_record(record))

    def test_new_has_age_zero(self):
        record = rec.decode(*rec.encode_new(12, rec.make_id(1, 3), 640, 320, 77, rec.FLAG_FALLBACK))
        self.assertEqual((record.name, record.frame, record.age, record.amp, record.flags), ("NEW", 12, 0, 77, 1))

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
        self.assertEqual(radius_squared(0x24), 768**2)
        self.assertEqual(radius_squared(0x78), 16**2)
        self.assertEqual(radius_squared(0x40), 0)

    def test_corrections(self):
        settings = LinkSettings.from_fields({"r1": 0x20, "r2": 0x18, "rb": 0x28, "max_cand": 0, "gap": 3})
        self.assertEqual((settings.r1_sq, settings.r2_sq), (240**2, 240**2))
        self.assertEqual((settings.rb_sq, settings.max_cand), (768**2, 1))
        self.assertEqual(LinkSettings.from_fields(dict(DEFAULT_LINK, rb=0x25)).rb_sq, 768**2)
        self.assertEqual(LinkSettings.from_fields(dict(DEFAULT_LINK, rb=0x24)).rb_sq, 768**2)
        self.assertEqual(LinkSettings.from_fields(dict(DEFAULT_LINK, rb=0x23)).rb_sq, 704**2)
        self.assertEqual(LinkSettings.from_fields(dict(DEFAULT_LINK, max_cand=7)).max_cand, 4)

    def test_largest_keys_fit(self):
        # The largest one-point distance at rb = 24 and the largest unmatched key keep their flag bits apart
        largest = KEY_ONE_POINT + radius_squared(0x24)
        self.assertLess(largest, 1 << 22)
        self.assertEqual(largest >> 20, 2)
        self.assertEqual((KEY_NO_MATCH + radius_squared(0x17)) >> 20, 1)

    def test_walk_order(self):
        # Bins (1,1), (0,0) twice, (2,1) and (1,0), given out of walk order
        points = [(20, 20), (3, 3), (5, 7), (40, 18), (17.9, 2)]
        frame = stored(0, points)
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
        self.assertEqual(
            [(e.frame, e.trk, e.new, e.end, e.stored, e.link_drops) for e in eobs(records)],
            [(0, 0, 1, 0, 1, 0), (1, 1, 0, 0, 1, 0), (2, 1, 0, 0, 1, 0), (3, 1, 0, 0, 1, 0), (4, 1, 0, 0, 1, 0)],
        )
        self.assertEqual(len(records), 10)

    def test_record_order_and_flags(self):
        # A saturated fallback particle keeps its flags on NEW and TRK
        frames = [frame_result(f, [(10 + 3 * f, 20)]) for f in range(3)]
        for frame in frames:
            frame.particles[:, 3:5] = 1
        records = decoded(run_linking(frames))
        self.assertEqual([(r.name, r.flags) for r in records], [("NEW", 3), ("EOB", 0), ("TRK", 3), ("EOB", 0)])
        self.assertEqual([r.amp for r in records if r.name != "EOB"], [100, 100])

    def test_detect_drops_and_batch_frame(self):
        frames = [frame_result(f, [], fifo_drops=f, cap_drops=70000 * (f == 2)) for f in range(4)]
        batches = eobs(run_linking(frames))
        self.assertEqual([(e.frame, e.detect_drops) for e in batches], [(0, 0), (1, 1), (2, 65535)])

    def test_first_frame_batch_alone(self):
        # One or two frames give the first frame's batch and no linking
        for count in (1, 2):
            frames = [frame_result(f, [(30, 30), (90, 30)], fifo_drops=3) for f in range(count)]
            records = decoded(run_linking(frames))
            self.assertEqual([(r.name, r.frame, r.slot, r.age) for r in records[:2]],
                             [("NEW", 0, 0, 0), ("NEW", 0, 1, 0)])
            eob = records[-1]
            self.assertEqual(len(records), 3)
            self.assertEqual((eob.frame, eob.trk, eob.new, eob.end, eob.stored, eob.detect_drops), (0, 0, 2, 0, 2, 3))

    def test_particle_seen_once(self):
        # A particle drawn in frame 2 only leaves as NEW in batch 2 and ends lost with age 0 in batch 3
        frames = []
        for number in range(6):
            points = [(10 + 3 * number, 20)]
            if number == 2:
                points.append((80, 45))
            frames.append(frame_result(number, points))
        batches = batches_of(run_linking(frames))
        self.assertEqual([batch[-1].frame for batch in batches], [0, 1, 2, 3, 4])
        born = [(r.frame, r.track_id, r.x, r.y, r.age) for r in batches[2] if r.name == "NEW"]
        self.assertEqual(born, [(2, 1, pixels(80), pixels(45), 0)])
        ended = [(r.frame, r.track_id, r.x, r.y, r.age, r.flags) for r in batches[3] if r.name == "END"]
        self.assertEqual(ended, [(3, 1, pixels(80), pixels(45), 0, rec.END_LOST)])
        self.assertEqual([(batch[-1].trk, batch[-1].new, batch[-1].end) for batch in batches],
                         [(0, 1, 0), (1, 0, 0), (1, 1, 0), (1, 0, 1), (1, 0, 0)])
        self.assertEqual(sum(r.name == "END" for batch in batches for r in batch), 1)

    def test_unconfirmed_one_point_tracks_end(self):
        # Static particles in frames 0 and 1 only: no continuation is ever confirmed
        frames = [frame_result(0, [(30, 30), (90, 30)]), frame_result(1, [(30, 30), (90, 30)])]
        frames += [frame_result(2, []), frame_result(3, [])]
        batches = batches_of(run_linking(frames))
        summary = [[(r.name, r.frame, r.track_id, r.age) for r in batch] for batch in batches]
        gen1 = rec.make_id(1, 0), rec.make_id(1, 1)
        self.assertEqual(summary[1][:4],
                         [("END", 1, 0, 0), ("END", 1, 1, 0), ("NEW", 1, gen1[1], 0), ("NEW", 1, gen1[0], 0)])
        self.assertEqual(summary[2][:2], [("END", 2, gen1[0], 0), ("END", 2, gen1[1], 0)])
        self.assertEqual([(b[-1].frame, b[-1].stored, b[-1].link_drops) for b in batches],
                         [(0, 2, 0), (1, 2, 0), (2, 0, 0)])


class ClaimRounds(unittest.TestCase):
    def claims(self, lists, seed=None, order=None):
        model = LinkModel(64, claim_order_seed=seed, claim_order=order)
        return model.claim_rounds(sorted(lists), lists)

    def every_order(self, lists):
        """Outcomes with the claims of every round applied in each order of the slots."""
        outcomes = []
        for permutation in itertools.permutations(sorted(lists)):
            rank = {slot: position for position, slot in enumerate(permutation)}
            outcomes.append(self.claims(lists, order=lambda claims: sorted(claims, key=rank.get)))
        return outcomes

    def test_collision_is_order_independent(self):
        # Tracks 3 and 5 both rank particle 7 first, 5 has the lower key
        lists = {3: [(40, 7), (90, 2)], 5: [(10, 7), (50, 1)]}
        self.assertEqual(self.every_order(lists), [{5: 7, 3: 2}] * 2)

    def test_equal_keys_go_to_lower_slot(self):
        lists = {6: [(10, 4)], 2: [(10, 4)]}
        self.assertEqual(self.every_order(lists), [{2: 4}] * 2)

    def test_established_beats_one_point(self):
        # An unmatched established key still beats the nearest one-point key, whatever the slots and order
        for established_key in (0, KEY_NO_MATCH + 57600):
            lists = {
                1: [(KEY_ONE_POINT + 1, 9), (KEY_ONE_POINT + 400, 4)],
                2: [(established_key, 9)],
                0: [(KEY_ONE_POINT + 0, 9)],
            }
            self.assertEqual(self.every_order(lists), [{2: 9, 1: 4}] * 6)

    def test_eviction_chain_into_round_three(self):
        # Round 1: 1 beats 0 on particle 10, 2 takes 11 and 3 takes 12.
        # Round 2: 0 moves to 11 and evicts 2. Round 3: 2 moves to 12 and evicts 3.
        lists = {
            0: [(10, 10), (20, 11), (99, 13)],
            1: [(5, 10)],
            2: [(30, 11), (40, 12)],
            3: [(50, 12), (60, 14)],
        }
        self.assertEqual(self.every_order(lists), [{0: 11, 1: 10, 2: 12}] * 24)

    def test_fourth_candidate_is_never_claimed(self):
        # Track 2 loses in every round and never reaches particle 23
        lists = {0: [(1, 20)], 1: [(1, 21)], 3: [(1, 22)], 2: [(5, 20), (5, 21), (5, 22), (5, 23)]}
        self.assertEqual(self.every_order(lists), [{0: 20, 1: 21, 3: 22}] * 24)

    def test_round_three_eviction_leaves_nothing(self):
        lists = {0: [(9, 30), (3, 32)], 1: [(1, 31), (2, 30)], 2: [(0, 31)], 3: [(5, 32), (1, 30)]}
        # Round 1: 1 loses 31 to 2. Round 2: 1 evicts 0 from 30. Round 3: 0 evicts 3, which stays empty.
        self.assertEqual(self.every_order(lists), [{1: 30, 2: 31, 0: 32}] * 24)

    def test_random_lists_match_round_winners(self):
        generator = random.Random(77)
        for case in range(300):
            tracks = generator.randint(1, 12)
            particles = generator.randint(1, 8)
            lists = {}
            for slot in generator.sample(range(40), tracks):
                chosen = generator.sample(range(particles), generator.randint(0, min(4, particles)))
                base = KEY_ONE_POINT if generator.random() < 0.4 else 0
                lists[slot] = sorted((base + generator.randint(0, 6), particle) for particle in chosen)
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


def slot_orders(count):
    """Claim orders that rank the slots 0 to count-1 in every permutation."""
    for permutation in itertools.permutations(range(count)):
        rank = {slot: position for position, slot in enumerate(permutation)}
        yield lambda claims, rank=rank: sorted(claims, key=lambda slot: rank.get(slot, slot))


class OnePoint(unittest.TestCase):
    def test_established_wins_contention(self):
        # Track A moves 4 pixels a frame along y = 30. Particle B shows in frame 2 only, so in linking 2 it is
        # a one-point track that reaches A's frame-3 point and is confirmed in frame 4; A's own key has a
        # frame-4 match in one variant and none in the other.
        for matched in (True, False):
            frames = []
            for number in range(6):
                points = [(20 + 4 * number, 30)]
                if number == 2:
                    points.append((30, 33))
                if number == 4:
                    points = ([(36, 30)] if matched else []) + [(34, 27)]
                frames.append(frame_result(number, points))
            outcomes = []
            for order in slot_orders(2):
                model = LinkModel(claim_order=order)
                outcomes.append(run_linking(frames, model=model))
            self.assertTrue(all(outcome == outcomes[0] for outcome in outcomes))
            batch = batches_of(outcomes[0])[3]
            self.assertEqual(
                [(r.name, r.track_id, r.x, r.y, r.age) for r in batch[:-1]],
                [("END", 1, pixels(30), pixels(33), 0), ("TRK", 0, pixels(32), pixels(30), 3)],
                f"matched {matched}",
            )

    def test_one_point_key_and_rank(self):
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.one_point = pixels(30), pixels(30), True
        frame1 = stored(1, [(32, 30), (34, 31)])
        frame2 = stored(2, [(38, 32.5)])
        ranked = model.ranked_candidates(slot, frame1, frame2, LinkSettings.from_fields(DEFAULT_LINK))
        self.assertEqual(ranked, [(KEY_ONE_POINT + 16**2, 1)])

    def test_nearest_fails_continuation(self):
        # The nearest frame-1 particle continues to (34, 30), where frame 2 has nothing; the second nearest is taken
        frames = [frame_result(0, [(30, 30)]), frame_result(1, [(32, 30), (34, 31)]), frame_result(2, [(38, 32)])]
        batches = batches_of(run_linking(frames))
        self.assertEqual(
            [(r.name, r.frame, r.track_id, r.x, r.y, r.age) for r in batches[1]],
            [("TRK", 1, 0, pixels(34), pixels(31), 1), ("NEW", 1, 1, pixels(32), pixels(30), 0),
             ("EOB", 1, 0, 0, 0, 0)],
        )

    def test_only_eight_nearest_are_checked(self):
        # Eight nearer particles fail the continuation, so the ninth is never a candidate
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.one_point = pixels(60), pixels(30), True
        near = [(60 + 1.5 * (index + 1), 30 + (index % 2)) for index in range(8)]
        frame1 = stored(1, near + [(45, 30)])
        frame2 = stored(2, [(30, 30)])
        settings = LinkSettings.from_fields(DEFAULT_LINK)
        self.assertEqual(model.ranked_candidates(slot, frame1, frame2, settings), [])
        frame1 = stored(1, near[:7] + [(45, 30)])
        self.assertEqual(model.ranked_candidates(slot, frame1, frame2, settings), [(KEY_ONE_POINT, 7)])

    def test_first_max_cand_confirmed(self):
        # Near order is 0, 1, 3, 2 and the misses are 1, 0, 0 and 0.5 pixels, so the nearest are kept
        # and then ranked by their miss
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.one_point = pixels(60), pixels(30), True
        frame1 = stored(1, [(62, 30), (58, 30), (60, 35), (60, 26)])
        frame2 = stored(2, [(64, 31), (56, 30), (60, 40), (60, 22.5)])
        expected = {1: [0], 2: [1, 0], 3: [1, 3, 0], 4: [1, 2, 3, 0]}
        for max_cand, order in expected.items():
            settings = LinkSettings.from_fields(dict(DEFAULT_LINK, max_cand=max_cand))
            ranked = model.ranked_candidates(slot, frame1, frame2, settings)
            self.assertEqual([index for _, index in ranked], order, f"max_cand {max_cand}")
        self.assertEqual([key - KEY_ONE_POINT for key, _ in ranked], [0, 0, 16**2, 32**2])

    def test_two_tracks_at_11_and_12_pixels(self):
        # One-point tracks 12 (slot 0) and 11 pixels (slot 1) from one frame-1 particle: the smaller
        # continuation miss wins, whatever the distance, slot or claim order
        for misses in ((0, 1), (1, 0)):
            frames = [frame_result(0, [(48, 30), (71, 30)]), frame_result(1, [(60, 30)]),
                      frame_result(2, [(72, 30 + misses[0]), (49, 30 + misses[1])])]
            loser, winner = (1, 0) if misses[0] < misses[1] else (0, 1)
            for order in slot_orders(2):
                batch = batches_of(run_linking(frames, model=LinkModel(claim_order=order)))[1]
                self.assertEqual(
                    [(r.name, r.track_id, r.x, r.age) for r in batch[:-1]],
                    [("END", loser, pixels((48, 71)[loser]), 0), ("TRK", winner, pixels(60), 1)],
                    f"misses {misses}",
                )

    def test_near_particles_at_11_and_12_pixels(self):
        # A one-point track keeps the nearer of two confirmed particles 11 and 12 pixels away when
        # max_cand is 1, although the farther one has the smaller miss; with 2 it takes the farther one
        frames = [frame_result(0, [(30, 30)]), frame_result(1, [(41, 30), (30, 42)]),
                  frame_result(2, [(52, 31), (30, 54)])]
        for max_cand, taken in ((1, (41, 30)), (2, (30, 42))):
            for frame in frames:
                frame.link = dict(DEFAULT_LINK, max_cand=max_cand)
            batch = batches_of(run_linking(frames))[1]
            trk = [(r.x, r.y) for r in batch if r.name == "TRK"]
            self.assertEqual(trk, [(pixels(taken[0]), pixels(taken[1]))], f"max_cand {max_cand}")

    def test_rb_limit(self):
        # A one-point track exactly 24 pixels from its particle links at rb = 24 and at a larger code,
        # which reads back as 24; at 23 pixels it does not
        points = [[(30, 30)], [(54, 30)], [(78, 30)]]
        for code, linked in ((0x24, True), (0x27, True), (0x23, False)):
            link = dict(DEFAULT_LINK, rb=code, r2=0x17)
            frames = [frame_result(number, points[number], link) for number in range(3)]
            names = [r.name for r in batches_of(run_linking(frames))[1]]
            self.assertEqual(names, ["TRK", "EOB"] if linked else ["END", "NEW", "EOB"], f"rb 0x{code:02x}")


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
        reference = run_linking(frames)
        for seed in (1, 2, 3):
            self.assertEqual(run_linking(frames, model=LinkModel(claim_order_seed=seed)), reference)
        trk = [(r.frame, r.track_id, r.y) for r in decoded(reference) if r.name == "TRK" and r.frame == 3]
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
        self.assertEqual([e.end for e in batches], [0, 0, 0, 0, 0, 0, 1, 0, 0])
        ends = [r for r in decoded(records) if r.name == "END"]
        self.assertEqual((ends[0].flags, ends[0].amp), (rec.END_LOST, 0))

    def test_gap_zero_ends_at_once(self):
        points = {f: [(10 + 4 * f, 30)] for f in range(4)}
        link = dict(DEFAULT_LINK, gap=0)
        frames = [frame_result(f, points.get(f, []), link) for f in range(7)]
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
        # A 24 pixel first step at rb = 24, then 31.5 and 39 pixels within r1 = 7.5
        link = {"r1": 0x17, "r2": 0x17, "rb": 0x24, "max_cand": 4, "gap": 1}
        points = [[(5, 30)], [(29, 30)], [(60.5, 30)], [(99.5, 30)], []]
        frames = [frame_result(f, point, link) for f, point in enumerate(points)]
        model = LinkModel()
        records = run_linking(frames, model=model)
        track = model.tracks[0]
        self.assertEqual((track.vx, track.vy, track.x), (1023, 0, pixels(99.5)))
        self.assertEqual(records[-2], rec.encode_trk(3, 0, pixels(99.5), pixels(30), 100, 3))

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

    def test_age_saturates(self):
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.vx, track.vy, track.age = pixels(20), pixels(20), pixels(1), 0, 4094
        settings = LinkSettings.from_fields(DEFAULT_LINK)
        frames = [stored(f, [(20 + f, 20)]) for f in range(4)]
        ages = []
        for k in range(1, 3):
            records = decoded(model.link(frames[k], frames[k + 1], settings))
            ages.append(records[0].age)
        self.assertEqual(ages, [4095, 4095])

    def test_unmatched_candidate_ranks_last(self):
        model = LinkModel()
        slot = model.allocate()
        track = model.tracks[slot]
        track.x, track.y, track.vx, track.vy = pixels(20), pixels(20), pixels(2), 0
        frame1 = stored(1, [(22, 20), (23, 21), (22.5, 19)])
        frame2 = stored(2, [(26, 22.5)])
        ranked = model.ranked_candidates(slot, frame1, frame2, LinkSettings.from_fields(DEFAULT_LINK))
        self.assertEqual([index for _, index in ranked], [1, 0, 2])
        self.assertEqual(ranked[1][0], KEY_NO_MATCH)
        self.assertEqual(ranked[2][0], KEY_NO_MATCH + 16**2 + 32**2)


class RunsAndStops(unittest.TestCase):
    def test_stop_links_to_the_end(self):
        frames = [frame_result(f, [(10 + 3 * f, 20)]) for f in range(4)]
        frames[-1].stop_after = True
        records = decoded(run_linking(frames))
        self.assertEqual([r.frame for r in records if r.rtype == rec.REC_EOB], [0, 1, 2, 3, 4])
        last = records[-2:]
        self.assertEqual((last[0].name, last[0].flags, last[0].frame, last[0].age), ("END", rec.END_STOP, 4, 4))
        self.assertEqual(last[0].x, pixels(22))
        self.assertEqual((last[1].flags, last[1].end, last[1].stored, last[1].trk, last[1].new),
                         (rec.EOB_STOP, 1, 0, 0, 0))

    def test_one_frame_run_then_stop(self):
        frames = [frame_result(0, [(30, 30)])]
        frames[0].stop_after = True
        records = decoded(run_linking(frames))
        self.assertEqual(
            [(r.name, r.frame, r.flags, r.age) for r in records if r.name != "EOB"],
            [("NEW", 0, 0, 0), ("END", 1, rec.END_LOST, 0)],
        )
        self.assertEqual([(e.frame, e.flags, e.new, e.end) for e in records if e.name == "EOB"],
                         [(0, 0, 1, 0), (1, rec.EOB_STOP, 0, 1)])

    def test_restart_after_stop(self):
        # Run 0 has frames 0 to 3, run 1 starts with frame 4, the same number as the stop batch
        frames = [frame_result(f, [(10 + 3 * f, 10), (10 + 3 * f, 40)], run=0) for f in range(4)]
        frames += [frame_result(f, [(50 + 2 * f, 20), (90, 30 + f)], run=1) for f in range(4, 8)]
        batches = batches_of(run_linking(frames))
        self.assertEqual([(b[-1].frame, b[-1].flags) for b in batches],
                         [(0, 0), (1, 0), (2, 0), (3, 0), (4, rec.EOB_STOP), (4, 0), (5, 0), (6, 0)])
        stop = [(r.name, r.slot, r.generation, r.age, r.flags) for r in batches[4][:-1]]
        self.assertEqual(stop, [("END", 0, 0, 4, rec.END_STOP), ("END", 1, 0, 4, rec.END_STOP)])
        self.assertEqual(batches[4][-1].stored, 0)

        # The first frame of run 1 gets NEW records only, from the most recently freed slot on
        first = [(r.name, r.frame, r.slot, r.generation, r.age) for r in batches[5]]
        self.assertEqual(first, [("NEW", 4, 1, 1, 0), ("NEW", 4, 0, 1, 0), ("EOB", 4, 0, 0, 0)])
        self.assertEqual((batches[5][-1].new, batches[5][-1].stored, batches[5][-1].end), (2, 2, 0))
        linked = [(r.name, r.frame, r.slot, r.age) for r in batches[6][:-1]]
        self.assertEqual(linked, [("TRK", 5, 1, 1), ("TRK", 5, 0, 1)])

    def test_stop_keeps_geometry_and_link_of_last_frame(self):
        # Run 1 is lower and has gap 0, but the stop linkings of run 0 coast within frame 2's height and gap
        run0_link = dict(DEFAULT_LINK, gap=2)
        run1_link = dict(DEFAULT_LINK, gap=0)
        frames = [frame_result(f, [(10 + f, 50 + f), (40 + f, 8)], link=run0_link, run=0) for f in range(3)]
        frames += [frame_result(f, [(20, 10)], link=run1_link, height=32, run=1) for f in range(3, 7)]
        batches = batches_of(run_linking(frames))
        self.assertEqual([(b[-1].frame, b[-1].flags) for b in batches],
                         [(0, 0), (1, 0), (2, 0), (3, rec.EOB_STOP), (3, 0), (4, 0), (5, 0)])
        stop = [(r.name, r.flags, r.slot, r.x, r.y, r.age) for r in batches[3][:-1]]
        self.assertEqual(stop, [("END", rec.END_STOP, 0, pixels(43), pixels(8), 3),
                                ("END", rec.END_STOP, 1, pixels(13), pixels(53), 3)])

    def test_stop_ends_one_point_tracks_lost(self):
        # A particle seen in the last frame only leaves as NEW and ends lost, not stop, in the stop batch
        frames = [frame_result(f, [(10 + 3 * f, 20)] + ([(90, 40)] if f == 3 else [])) for f in range(4)]
        frames[-1].stop_after = True
        batch = batches_of(run_linking(frames))[-1]
        self.assertEqual([(r.name, r.flags, r.slot, r.age) for r in batch[:-1]],
                         [("END", rec.END_LOST, 1, 0), ("END", rec.END_STOP, 0, 4)])


class TrackTable(unittest.TestCase):
    def test_coasting_tracks_give_way(self):
        # Three tracks vanish after frame 2 and two particles appear in frame 3 with room for four tracks,
        # so the first coasting track in slot order ends and both particles get a slot
        link = dict(DEFAULT_LINK, gap=3)
        lanes = [(10, 10), (10, 30), (10, 50)]
        points = {f: [(x + 3 * f, y) for x, y in lanes] for f in range(3)}
        points[3] = points[4] = [(100, 20), (100, 40)]
        frames = [frame_result(f, points.get(f, []), link) for f in range(6)]
        model = LinkModel(max_tracks=4)
        batches = batches_of(run_linking(frames, max_tracks=4, model=model))
        body = [(r.name, r.slot, r.generation, r.x, r.age) for r in batches[3][:-1]]
        self.assertEqual(body, [("END", 0, 0, pixels(16), 2), ("NEW", 0, 1, pixels(100), 0),
                                ("NEW", 3, 0, pixels(100), 0)])
        self.assertEqual((batches[3][-1].link_drops, model.batches[3]["forced"], model.batches[3]["coast"]), (0, 1, 2))
        self.assertEqual(model.stats["drop_table"], 0)

    def test_table_drops(self):
        # Room for two tracks and three particles a frame: one link drop a batch, counted in its own frame
        lanes = [(10, 10), (10, 30), (10, 50)]
        frames = [frame_result(f, [(x + 3 * f, y) for x, y in lanes]) for f in range(4)]
        model = LinkModel(max_tracks=2)
        records = run_linking(frames, max_tracks=2, model=model)
        started = [(r.frame, r.track_id, r.y) for r in decoded(records) if r.name == "NEW"]
        self.assertEqual(started, [(0, 0, pixels(10)), (0, 1, pixels(30))])
        self.assertEqual([(e.frame, e.new, e.trk, e.link_drops, e.stored) for e in eobs(records)],
                         [(0, 2, 0, 1, 3), (1, 0, 2, 1, 3), (2, 0, 2, 1, 3)])
        self.assertEqual((model.stats["drop_table"], model.stats["drop_link"]), (3, 3))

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
        records = run_linking(frames, model=model)
        elapsed = time.monotonic() - began
        print(f"\n  first frame and two linkings of 8192 particles: {elapsed:.2f} s, "
              f"{model.batches[-1]['live_tracks']} live tracks", flush=True)
        self.assertEqual([batch["live_tracks"] for batch in model.batches], [8192] * 3)
        self.assertEqual([(e.stored, e.trk + e.new, e.link_drops) for e in eobs(records)], [(8192, 8192, 0)] * 3)
        self.assertGreater(eobs(records)[-1].trk, 7000)
        self.assertLess(elapsed, 120)

    def test_leaving_tracks_never_drop_particles(self):
        # 8192 particles cross the frame at 15 pixels a frame, so about 96 leave and 96 enter every frame
        # while the table is full; the tracks that leave coast and must give their slots to the new ones
        for gap in (1, 2, 3):
            generator = np.random.default_rng(1500 + gap)
            x = generator.uniform(0, 1279, 8192)
            y = generator.uniform(0, 1023, 8192)
            link = dict(DEFAULT_LINK, gap=gap)
            frames = []
            for number in range(5):
                if number:
                    x = x + 15
                    entering = x > 1279
                    x[entering] = generator.uniform(0, 15, int(entering.sum()))
                    y[entering] = generator.uniform(0, 1023, int(entering.sum()))
                frames.append(frame_result(number, np.stack([x, y], 1).tolist(), link, 1280, 1024))
            model = LinkModel()
            began = time.monotonic()
            batches = eobs(run_linking(frames, model=model))
            forced = sum(batch["forced"] for batch in model.batches)
            print(f"\n  gap {gap}: {len(batches)} batches, {forced} coasting tracks ended early, "
                  f"{time.monotonic() - began:.1f} s", end="", flush=True)
            self.assertEqual([(e.link_drops, e.trk + e.new) for e in batches], [(0, 8192)] * len(batches))
            self.assertGreater(forced, 0)
            self.assertEqual(model.stats["drop_table"], 0)
        print(flush=True)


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
    def test_every_frame_closes_in_its_own_batch(self):
        for seed in range(6):
            frames = random_scene(seed, 12, 60)
            if seed >= 4:
                frames[7].stop_after = True
                for frame in frames[8:]:
                    frame.run = 1
            max_tracks = 40 if seed % 2 else 8192
            batches = batches_of(run_linking(frames, max_tracks=max_tracks))
            print(f"\n  seed {seed}: {len(batches)} batches", end="", flush=True)
            self.assertEqual(len(batches), len(frames) - 1 + (seed >= 4))

            live = {}
            one_point = set()
            for batch in batches:
                eob = batch[-1]
                body = batch[:-1]
                kinds = [record.name for record in body]
                lost = sum(r.name == "END" and r.flags == rec.END_LOST for r in body)
                stops = sum(r.name == "END" and r.flags == rec.END_STOP for r in body)
                points = kinds[lost:len(kinds) - stops]

                # Check record order, frames and counts
                self.assertEqual(kinds[:lost], ["END"] * lost)
                self.assertNotIn("END", points)
                self.assertEqual([r.flags for r in body[len(kinds) - stops:]], [rec.END_STOP] * stops)
                self.assertTrue(all(r.frame == eob.frame for r in body))
                self.assertEqual((eob.end, eob.trk, eob.new), (lost + stops, points.count("TRK"), points.count("NEW")))
                self.assertEqual(eob.stored, eob.trk + eob.new + eob.link_drops)
                if max_tracks == 8192:
                    self.assertEqual(eob.link_drops, 0)
                ends = [r.slot for r in body if r.name == "END"]
                self.assertEqual(ends[:lost], sorted(ends[:lost]))
                self.assertEqual(ends[lost:], sorted(ends[lost:]))

                # Check IDs, and that every one-point track is linked or ends with age 0 in the next batch
                for record in body[:lost]:
                    self.assertEqual(live.pop(record.slot), record.track_id)
                    if record.track_id in one_point:
                        self.assertEqual(record.age, 0)
                for record in body[lost:len(kinds) - stops]:
                    if record.name == "NEW":
                        self.assertNotIn(record.slot, live)
                        self.assertEqual(record.age, 0)
                        live[record.slot] = record.track_id
                    else:
                        self.assertEqual(live[record.slot], record.track_id)
                        if record.track_id in one_point:
                            self.assertEqual(record.age, 1)
                for record in body[len(kinds) - stops:]:
                    self.assertEqual(live.pop(record.slot), record.track_id)
                self.assertLessEqual(one_point, {r.track_id for r in body if r.name in ("TRK", "END")})
                one_point = {r.track_id for r in body if r.name == "NEW"}
                self.assertLessEqual(len(live), max_tracks)
                if eob.flags & rec.EOB_STOP:
                    self.assertEqual((live, eob.stored), ({}, 0))
        print(flush=True)


def brute_force_linking(frames, max_tracks):
    """Straight reading of the linking rules for one run without a stop, with whole-frame distance arrays."""
    tracks, generation, free, records = {}, {}, [], []
    high_water = 0

    def squared(table, x, y):
        return (table[:, 0] - x) ** 2 + (table[:, 1] - y) ** 2

    def update(number, held, counts):
        nonlocal high_water
        frame = frames[number]
        table = frame.particles.astype(np.int64)
        holders = {particle: slot for slot, particle in held.items()}
        order = sorted(range(len(table)), key=lambda i: (table[i][1] >> 9, table[i][0] >> 9, -i))
        for index in order:
            cx, cy, amp, saturated, fallback = (int(value) for value in table[index])
            flags = saturated * 2 + fallback
            if index in holders:
                slot = holders[index]
                x, y, vx, vy, age, gap, one = tracks[slot]
                velocity = (min(max(cx - x, -1023), 1023), min(max(cy - y, -1023), 1023))
                tracks[slot] = (cx, cy, *velocity, min(age + 1, 4095), 0, False)
                track_id = generation[slot] * 8192 + slot
                records.append(rec.encode_trk(number, track_id, cx, cy, amp, min(age + 1, 4095), flags))
                counts["trk"] += 1
            elif free or high_water < max_tracks:
                if free:
                    slot = free.pop()
                    generation[slot] = (generation[slot] + 1) % 256
                else:
                    slot, high_water = high_water, high_water + 1
                    generation[slot] = 0
                tracks[slot] = (cx, cy, 0, 0, 0, 0, True)
                records.append(rec.encode_new(number, generation[slot] * 8192 + slot, cx, cy, amp, flags))
                counts["new"] += 1
            else:
                counts["drop"] += 1

    def close(number, counts):
        frame = frames[number]
        detect = frame.fifo_drops + frame.cap_drops
        records.append(rec.encode_eob(number, 0, detect, counts["drop"], counts["trk"], counts["new"], counts["end"],
                                      len(frame.particles)))

    counts = {"trk": 0, "new": 0, "end": 0, "drop": 0}
    update(0, {}, counts)
    close(0, counts)
    for k in range(len(frames) - 2):
        near, after = (frames[k + j].particles[:, :2].astype(np.int64) for j in (1, 2))
        fields = frames[k + 2].link
        r1, r2, rb = (radius_squared(fields[name]) for name in ("r1", "r2", "rb"))

        def hit(x, y):
            distance = squared(after, x, y)
            return int(distance.min()) if len(distance) and distance.min() <= r2 else None

        # Search every track
        lists = {}
        for slot, (x, y, vx, vy, age, gap, one) in sorted(tracks.items()):
            if one:
                distance = squared(near, x, y)
                options = sorted((int(d), i) for i, d in enumerate(distance) if d <= rb)[:8]
                misses = [(hit(2 * near[i][0] - x, 2 * near[i][1] - y), i) for _, i in options]
                confirmed = [(2**21 + miss, i) for miss, i in misses if miss is not None]
                lists[slot] = sorted(confirmed[: fields["max_cand"]])
                continue
            distance = squared(near, x + vx, y + vy)
            kept = sorted((int(d), i) for i, d in enumerate(distance) if d <= r1)[: fields["max_cand"]]
            ranked = []
            for miss, index in kept:
                cx, cy = near[index]
                key = hit(3 * cx - 2 * x - vx, 3 * cy - 2 * y - vy)
                ranked.append((2**20 + miss if key is None else key, index))
            lists[slot] = sorted(ranked)
        held = reference_rounds(lists)

        # Coast and end with the slot rule
        width, height = frames[k + 1].width, frames[k + 1].height
        counts = {"trk": 0, "new": 0, "end": 0, "drop": 0}
        idle = [slot for slot in sorted(tracks) if slot not in held]
        ending = {slot for slot in idle if tracks[slot][6] or tracks[slot][5] >= fields["gap"]}
        spare = len(near) - len(held) - (max_tracks - len(tracks)) - len(ending)
        ending |= set([slot for slot in idle if slot not in ending][: max(spare, 0)])
        for slot in idle:
            x, y, vx, vy, age, gap, one = tracks[slot]
            if slot in ending:
                records.append(rec.encode_end(k + 1, generation[slot] * 8192 + slot, x, y, age, rec.END_LOST))
                del tracks[slot]
                free.append(slot)
                counts["end"] += 1
            else:
                x = min(max(x + vx, 0), 32 * (width - 1))
                y = min(max(y + vy, 0), 32 * (height - 1))
                tracks[slot] = (x, y, vx, vy, min(age + 1, 4095), gap + 1, one)
        update(k + 1, held, counts)
        close(k + 1, counts)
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


if __name__ == "__main__":
    unittest.main(verbosity=2)
