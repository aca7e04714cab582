#!/usr/bin/env python3
# Arua-PTV scene generator

import argparse
import math
import os
import sys
import zlib

import numpy as np
import yaml

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import apv_regs_model as regs  # noqa: E402

ERF = np.frompyfunc(math.erf, 1, 1)
LAMB_OSEEN_PEAK = 1.1209  # radius of peak swirl, in core radii

TB_DEFAULTS = {"stall_pct": 0, "hblank": 0, "vblank": 0, "bp_pct": 0, "bp_burst": 1}
LINK_CYCLES_PER_PARTICLE = 64

# How a particle moves
FLOWING = 0
OWN_VELOCITY = 1
FIXED = 2


def named_seed(name):
    return zlib.crc32(str(name).encode()) & 0x7FFFFFFF


def log(message):
    print(f"apv_scene: {message}", flush=True)


class Population:
    """Particles that move with the flow and carry ground-truth identities."""

    def __init__(self):
        self.next_id = 0
        self.x = np.zeros(0)
        self.y = np.zeros(0)
        self.vx = np.zeros(0)
        self.vy = np.zeros(0)
        self.ax = np.zeros(0)
        self.ay = np.zeros(0)
        self.amplitude = np.zeros(0)
        self.diameter = np.zeros(0)
        self.ident = np.zeros(0, dtype=np.int64)
        self.kind = np.zeros(0, dtype=np.int8)
        self.first = np.zeros(0, dtype=np.int64)
        self.last = np.zeros(0, dtype=np.int64)

    def add(self, x, y, amplitude, diameter, kind, vx=None, vy=None, frames=None, ax=None, ay=None):
        count = len(x)
        zeros = np.zeros(count)
        first, last = frames if frames is not None else (0, 1 << 30)
        self.first = np.concatenate([self.first, np.full(count, first, dtype=np.int64)])
        self.last = np.concatenate([self.last, np.full(count, last, dtype=np.int64)])
        self.x = np.concatenate([self.x, x])
        self.y = np.concatenate([self.y, y])
        self.vx = np.concatenate([self.vx, zeros if vx is None else vx])
        self.vy = np.concatenate([self.vy, zeros if vy is None else vy])
        self.ax = np.concatenate([self.ax, zeros if ax is None else ax])
        self.ay = np.concatenate([self.ay, zeros if ay is None else ay])
        self.amplitude = np.concatenate([self.amplitude, amplitude])
        self.diameter = np.concatenate([self.diameter, diameter])
        self.ident = np.concatenate([self.ident, np.arange(self.next_id, self.next_id + count)])
        self.kind = np.concatenate([self.kind, np.full(count, kind, dtype=np.int8)])
        self.next_id += count

    def renew(self, mask):
        # Give respawned particles new identities so that the old track ends
        count = int(mask.sum())
        self.ident[mask] = np.arange(self.next_id, self.next_id + count)
        self.next_id += count


def draw_range(rng, bounds, count):
    low, high = (bounds, bounds) if np.isscalar(bounds) else bounds
    return rng.uniform(low, high, count)


def spaced_points(rng, count, x_range, y_range, min_spacing):
    """Uniform random points, thinned so that no two lie closer than min_spacing."""
    if min_spacing <= 0:
        return rng.uniform(*x_range, count), rng.uniform(*y_range, count)
    cell = min_spacing / math.sqrt(2)
    grid = {}
    points = []
    attempts = 0
    while len(points) < count and attempts < 30 * count + 100:
        attempts += 1
        px = rng.uniform(*x_range)
        py = rng.uniform(*y_range)
        gx, gy = int(px // cell), int(py // cell)
        clear = True
        for nx in range(gx - 2, gx + 3):
            for ny in range(gy - 2, gy + 3):
                other = grid.get((nx, ny))
                if other is not None and (other[0] - px) ** 2 + (other[1] - py) ** 2 < min_spacing**2:
                    clear = False
        if clear:
            grid[(gx, gy)] = (px, py)
            points.append((px, py))
    if len(points) < count:
        log(f"only {len(points)} of {count} particles fit at spacing {min_spacing}")
    points = np.array(points).reshape(-1, 2)
    return points[:, 0], points[:, 1]


class Flow:
    def __init__(self, spec, width, height):
        self.kind = spec.get("kind", "still")
        self.width = width
        self.height = height
        self.centre = np.array(spec.get("centre", [(width - 1) / 2, (height - 1) / 2]), dtype=float)
        self.velocity = np.array(spec.get("velocity", [0.0, 0.0]), dtype=float)
        self.step = float(spec.get("step", 1.0))
        self.period = float(spec.get("period", 8.0))
        self.steps_taken = 0
        reach = math.hypot(width, height) / 2
        if self.kind == "lamb_oseen":
            self.core = float(spec.get("core_radius", min(width, height) / 8))
            self.peak = float(spec["peak_displacement"])
            self.swirl_scale = self.peak / self.swirl(LAMB_OSEEN_PEAK * self.core)
        if self.kind == "rotating":
            self.radius = float(spec.get("radius", reach))
            self.omega = float(spec["max_displacement"]) / self.radius
        self.max_displacement = {
            "still": 0.0,
            "uniform": float(np.hypot(*self.velocity)),
            "oscillating": float(np.hypot(*self.velocity)),
            "lamb_oseen": getattr(self, "peak", 0.0),
            "rotating": float(spec.get("max_displacement", 0.0)) * reach / getattr(self, "radius", reach),
            "random_walk": 4 * self.step,
        }[self.kind]
        self.circular = self.kind in ("lamb_oseen", "rotating")

    def swirl(self, radius):
        radius = np.maximum(radius, 1e-9)
        return (1 - np.exp(-(radius**2) / self.core**2)) / radius

    def advance(self, rng, x, y):
        if self.kind == "uniform":
            return x + self.velocity[0], y + self.velocity[1]
        if self.kind == "oscillating":
            phase = math.cos(2 * math.pi * self.steps_taken / self.period)
            self.steps_taken += 1
            return x + phase * self.velocity[0], y + phase * self.velocity[1]
        if self.kind == "random_walk":
            return x + rng.normal(0, self.step, len(x)), y + rng.normal(0, self.step, len(y))
        if not self.circular:
            return x, y

        # Rotate exactly about the centre, so radius is kept and the truth has no step error
        dx = x - self.centre[0]
        dy = y - self.centre[1]
        radius = np.hypot(dx, dy)
        if self.kind == "lamb_oseen":
            angle = self.swirl_scale * self.swirl(radius) / np.maximum(radius, 1e-9)
        else:
            angle = np.full(len(x), self.omega)
        cosine, sine = np.cos(angle), np.sin(angle)
        return self.centre[0] + cosine * dx - sine * dy, self.centre[1] + sine * dx + cosine * dy


class Scene:
    def __init__(self, case, width, height):
        scene = case.get("scene", {})
        self.spec = scene
        self.width = width
        self.height = height
        self.frames = int(scene.get("frames", 4))
        self.rng = np.random.default_rng(named_seed(scene.get("seed", case["name"])))
        self.offset = float(scene.get("offset", 64))
        self.read_noise = float(scene.get("read_noise", 0.0))
        self.shot_gain = float(scene.get("shot_gain", 0.0))
        self.churn = float(scene.get("churn", 0.0))
        self.flow = Flow(scene.get("flow", {}), width, height)
        margin = scene.get("margin", 6 + 2 * math.ceil(self.flow.max_displacement))
        self.domain_x = (-margin, width - 1 + margin)
        self.domain_y = (-margin, height - 1 + margin)
        self.population = Population()
        self.frame = 0
        self.backgrounds = []
        self.crosses = []
        self.seed_particles()
        for feature in scene.get("features", []):
            self.add_feature(feature)

    def seed_particles(self):
        spec = self.spec.get("particles")
        if not spec:
            return
        area_frame = self.width * self.height
        if self.flow.circular:
            reach = math.hypot(self.width, self.height) / 2 + self.flow.max_displacement + 6
            self.domain_x = (self.flow.centre[0] - reach, self.flow.centre[0] + reach)
            self.domain_y = (self.flow.centre[1] - reach, self.flow.centre[1] + reach)
        area_domain = (self.domain_x[1] - self.domain_x[0]) * (self.domain_y[1] - self.domain_y[0])
        if "density" in spec:
            count = round(float(spec["density"]) * area_domain)
        else:
            count = round(int(spec["count"]) * area_domain / area_frame)
        x, y = spaced_points(self.rng, count, self.domain_x, self.domain_y, float(spec.get("min_spacing", 0)))
        count = len(x)
        self.population.add(
            x,
            y,
            draw_range(self.rng, spec.get("amplitude", [200, 600]), count),
            draw_range(self.rng, spec.get("diameter", [2.5, 4.0]), count),
            kind=FLOWING,
        )

    def add_feature(self, feature):
        kind = feature["kind"]
        amplitude = feature.get("amplitude", 400)
        diameter = feature.get("diameter", 3.0)
        width, height = self.width, self.height
        points = []
        if kind == "particle":
            self.population.add(
                np.array([float(feature["x"])]),
                np.array([float(feature["y"])]),
                np.array([float(amplitude)]),
                np.array([float(diameter)]),
                kind=OWN_VELOCITY,
                vx=np.array([float(feature.get("vx", 0.0))]),
                vy=np.array([float(feature.get("vy", 0.0))]),
                frames=feature.get("frames"),
                ax=np.array([float(feature.get("ax", 0.0))]),
                ay=np.array([float(feature.get("ay", 0.0))]),
            )
            return
        if kind == "corners":
            inset = feature.get("inset", 0.0)
            points = [
                (inset, inset),
                (width - 1 - inset, inset),
                (inset, height - 1 - inset),
                (width - 1 - inset, height - 1 - inset),
            ]
        elif kind == "adjacent_equal":
            # Half-pixel centres give exactly equal neighbouring pixels when noise is off
            spacing = feature.get("spacing", 12)
            patterns = [(0.5, 0.0), (0.0, 0.5), (0.5, 0.5), (-0.5, 0.0)]
            index = 0
            for py in range(6, height - 6, spacing):
                for px in range(6, width - 6, spacing):
                    offset = patterns[index % len(patterns)]
                    points.append((px + offset[0], py + offset[1]))
                    index += 1
        elif kind == "bin_edges":
            jitter = feature.get("jitter", 0.5)
            for by in range(0, height + 1, 16):
                for bx in range(0, width + 1, 16):
                    for px, py in ((bx, by), (bx + 8, by), (bx, by + 8)):
                        if px <= width - 1 + 0.5 and py <= height - 1 + 0.5:
                            points.append(
                                (
                                    px + self.rng.uniform(-jitter, jitter) if px % 16 == 0 else px,
                                    py + self.rng.uniform(-jitter, jitter) if py % 16 == 0 else py,
                                )
                            )
        elif kind == "dense_row":
            spacing = feature.get("spacing", 3)
            for row in np.atleast_1d(feature["row"]):
                for px in np.arange(feature.get("start", 1), width - 1, spacing):
                    points.append((float(px) + feature.get("shift", 0.0), float(row)))
        elif kind == "row_ends":
            insets = np.atleast_1d(feature.get("inset", 2.0))
            jitter = feature.get("jitter", 0.0)
            rows = np.arange(feature.get("start", 1), height - 1, feature.get("spacing", 2))
            for index, py in enumerate(rows):
                inset = float(insets[index % len(insets)]) + self.rng.uniform(-jitter, jitter)
                points.append((width - 1 - inset, float(py)))
        elif kind == "lattice":
            spacing = feature.get("spacing", 4)
            jitter = feature.get("jitter", 0.0)
            for py in np.arange(feature.get("start", 2), height - 1, spacing):
                for px in np.arange(feature.get("start", 2), width - 1, spacing):
                    points.append(
                        (px + self.rng.uniform(-jitter, jitter), py + self.rng.uniform(-jitter, jitter))
                    )
        elif kind in ("wall", "glare"):
            self.backgrounds.append(feature)
            return
        elif kind == "cross":
            first, last = feature.get("frames", (0, 1 << 30))
            self.crosses.append(
                {
                    "x": int(feature["x"]),
                    "y": int(feature["y"]),
                    "amplitude": float(amplitude),
                    "arm": float(feature["arm"]),
                    "first": first,
                    "last": last,
                    "id": self.population.next_id,
                }
            )
            self.population.next_id += 1
            return
        else:
            raise ValueError(f"unknown feature {kind}")
        points = np.array(points, dtype=float).reshape(-1, 2)
        count = len(points)
        self.population.add(
            points[:, 0],
            points[:, 1],
            draw_range(self.rng, amplitude, count),
            draw_range(self.rng, diameter, count),
            kind=FIXED,
            frames=feature.get("frames"),
        )

    def step(self):
        population = self.population
        flowing = population.kind == FLOWING
        if flowing.any():
            x, y = self.flow.advance(self.rng, population.x[flowing], population.y[flowing])
            population.x[flowing] = x
            population.y[flowing] = y

            # Wrap particles that leave the domain, as new particles on the far side
            if not self.flow.circular:
                span_x = self.domain_x[1] - self.domain_x[0]
                span_y = self.domain_y[1] - self.domain_y[0]
                outside = (
                    (x < self.domain_x[0]) | (x >= self.domain_x[1]) | (y < self.domain_y[0]) | (y >= self.domain_y[1])
                )
                x = np.where(outside, (x - self.domain_x[0]) % span_x + self.domain_x[0], x)
                y = np.where(outside, (y - self.domain_y[0]) % span_y + self.domain_y[0], y)
                left = np.zeros(len(population.x), dtype=bool)
                left[flowing] = outside
                population.x[flowing] = x
                population.y[flowing] = y
                population.renew(left)

            # Replace a fraction of particles inside the field
            if self.churn > 0:
                replaced = np.zeros(len(population.x), dtype=bool)
                replaced[flowing] = self.rng.random(int(flowing.sum())) < self.churn
                count = int(replaced.sum())
                population.x[replaced] = self.rng.uniform(*self.domain_x, count)
                population.y[replaced] = self.rng.uniform(*self.domain_y, count)
                population.renew(replaced)

        moving = population.kind == OWN_VELOCITY
        population.x[moving] += population.vx[moving]
        population.y[moving] += population.vy[moving]
        population.vx[moving] += population.ax[moving]
        population.vy[moving] += population.ay[moving]

    def background(self, rows):
        level = np.zeros((rows, self.width))
        columns = np.arange(self.width)
        lines = np.arange(rows)[:, None]
        for feature in self.backgrounds:
            amount = float(feature.get("level", 300))
            if feature["kind"] == "wall":
                if "column" in feature:
                    level += amount * (columns >= feature["column"])[None, :]
                else:
                    level += amount * (lines >= feature["row"])
            else:
                sigma = float(feature.get("width", 8)) / 2.355
                if "column" in feature:
                    level += amount * np.exp(-((columns - feature["column"]) ** 2) / (2 * sigma**2))[None, :]
                else:
                    level += amount * np.exp(-((lines - feature["row"]) ** 2) / (2 * sigma**2))
        return level

    def shown(self):
        return (self.population.first <= self.frame) & (self.frame <= self.population.last)

    def shown_crosses(self):
        return [cross for cross in self.crosses if cross["first"] <= self.frame <= cross["last"]]

    def render(self, rows):
        """Raw codes of one frame, rows x width, with the particles integrated over each pixel."""
        population = self.population
        sigma = population.diameter / 4
        half = int(math.ceil(3 * sigma.max() + 1)) if len(sigma) else 1
        signal = np.zeros((rows + 2 * half, self.width + 2 * half))
        inside = (
            self.shown()
            & (population.x > -half)
            & (population.x < self.width - 1 + half)
            & (population.y > -half)
            & (population.y < rows - 1 + half)
        )
        if inside.any():
            x = population.x[inside]
            y = population.y[inside]
            s = sigma[inside]
            left = np.round(x).astype(np.int64) - half
            top = np.round(y).astype(np.int64) - half
            taps = np.arange(2 * half + 2)
            edges_x = (left[:, None] + taps[None, :] - 0.5 - x[:, None]) / (s[:, None] * math.sqrt(2))
            edges_y = (top[:, None] + taps[None, :] - 0.5 - y[:, None]) / (s[:, None] * math.sqrt(2))
            weight_x = np.diff(ERF(edges_x).astype(float), axis=1)
            weight_y = np.diff(ERF(edges_y).astype(float), axis=1)
            norm = population.amplitude[inside] * (math.pi / 2) * s**2
            patch = norm[:, None, None] * weight_y[:, :, None] * weight_x[:, None, :]
            span = np.arange(2 * half + 1)
            rows_index = (top[:, None] + half + span[None, :])[:, :, None]
            cols_index = (left[:, None] + half + span[None, :])[:, None, :]
            rows_index = np.broadcast_to(rows_index, patch.shape)
            cols_index = np.broadcast_to(cols_index, patch.shape)
            valid = (
                (rows_index >= 0) & (rows_index < signal.shape[0]) & (cols_index >= 0) & (cols_index < signal.shape[1])
            )
            np.add.at(signal, (rows_index[valid], cols_index[valid]), patch[valid])
        signal = signal[half : half + rows, half : half + self.width] + self.background(rows)

        # Add the exact pixel values of each cross
        for cross in self.shown_crosses():
            for dx, dy, value in ((0, 0, cross["amplitude"]), (-1, 0, cross["arm"]), (1, 0, cross["arm"]),
                                  (0, -1, cross["arm"]), (0, 1, cross["arm"])):
                px, py = cross["x"] + dx, cross["y"] + dy
                if 0 <= px < self.width and 0 <= py < rows:
                    signal[py, px] += value

        # Add shot and read noise, then quantise
        if self.shot_gain > 0:
            signal = self.rng.poisson(np.maximum(signal, 0) / self.shot_gain) * self.shot_gain
        if self.read_noise > 0:
            signal = signal + self.rng.normal(0, self.read_noise, signal.shape)
        return np.clip(np.rint(self.offset + signal), 0, 1023).astype(np.int64)

    def truth(self, sensor_frame):
        population = self.population
        seen = (
            self.shown()
            & (population.x >= -0.5)
            & (population.x < self.width - 0.5)
            & (population.y >= -0.5)
            & (population.y < self.height - 0.5)
        )
        crosses = [
            cross for cross in self.shown_crosses() if 0 <= cross["x"] < self.width and 0 <= cross["y"] < self.height
        ]
        count = int(seen.sum()) + len(crosses)
        return {
            "frame": np.full(count, sensor_frame),
            "id": np.concatenate([population.ident[seen], [cross["id"] for cross in crosses]]).astype(np.int64),
            "x": np.concatenate([population.x[seen], [float(cross["x"]) for cross in crosses]]),
            "y": np.concatenate([population.y[seen], [float(cross["y"]) for cross in crosses]]),
            "amplitude": np.concatenate([population.amplitude[seen], [cross["amplitude"] for cross in crosses]]),
            "diameter": np.concatenate([population.diameter[seen], np.zeros(len(crosses))]),
        }


def pack_rows(image):
    """One 40-bit tdata word per beat, pixel x+i in bits 10i+9:10i."""
    rows, width = image.shape
    lanes = image.reshape(rows, width // 4, 4).astype(np.uint64)
    words = lanes[..., 0] | lanes[..., 1] << 10 | lanes[..., 2] << 20 | lanes[..., 3] << 30
    return words


def frame_beats(image, edits):
    """Beats of one sensor frame as (tdata, tuser, tlast) rows, after malformed edits."""
    words = pack_rows(image)
    rows = image.shape[0]
    lines = []
    for row in range(rows):
        line = [[int(word), 0, 0] for word in words[row]]
        line[-1][2] = 1
        lines.append(line)
    cut = None
    for edit in edits:
        kind = edit["kind"]
        if kind == "short_line":
            line = lines[edit["line"]][: edit["beats"]]
            for beat in line:
                beat[2] = 0
            line[-1][2] = 1
            lines[edit["line"]] = line
        elif kind == "long_line":
            line = lines[edit["line"]]
            extra = [[beat[0], 0, 0] for beat in line[: edit["extra"]]]
            line[-1][2] = 0
            line.extend(extra)
            line[-1][2] = 1
        elif kind == "missing_tlast":
            lines[edit["line"]][-1][2] = 0
        elif kind == "extra_lines":
            for row in range(edit["lines"]):
                line = [[int(word), 0, 0] for word in words[-1 - row % rows]]
                line[-1][2] = 1
                lines.append(line)
        elif kind == "sof_inside":
            cut = (edit["line"], edit.get("beat", 0))
        elif kind != "missing_sof":
            raise ValueError(f"unknown stream edit {kind}")
    if cut is not None:
        lines = lines[: cut[0]] + [lines[cut[0]][: cut[1]]]
    beats = [beat for line in lines for beat in line]
    if beats and not any(edit["kind"] == "missing_sof" for edit in edits):
        beats[0][1] = 1
    return beats


def register_fields(spec, width, height):
    fields = dict(regs.RESET_FIELDS)
    fields["width"] = width
    fields["height"] = height
    fields["run"] = 1
    return update_fields(fields, spec or {})


def update_fields(fields, spec):
    fields = dict(fields)
    for name, value in spec.items():
        if name == "ref":
            fields["ref16"] = {16: 1, 8: 0}[int(value)]
        elif name in regs.FLOAT_FIELDS and not (isinstance(value, str) and value.startswith("raw:")):
            fields[name] = regs.fp_encode(float(value))
        elif isinstance(value, str) and value.startswith("raw:"):
            fields[name] = int(value[4:], 0)
        elif name in regs.FIELDS:
            fields[name] = int(value)
        else:
            raise ValueError(f"unknown register field {name}")
    return fields


def touched_registers(spec):
    names = set()
    for name in spec:
        field = "ref16" if name == "ref" else name
        names.add(regs.FIELDS[field][0])
    return [name for name in regs.SHADOWED if name in names]


def beat_index(at, frame_start, line_length):
    if isinstance(at, int):
        return at
    frame = at["frame"]
    return frame_start[frame] + at.get("line", 0) * line_length[frame] + at.get("beat", 0)


def pause_list(entries, frame_start, line_length, beat_count):
    """Pauses as beat:cycles pairs in stream order, each placed before its beat."""
    pauses = {}
    for entry in entries:
        cycles = int(entry["cycles"])
        if cycles < 1:
            raise ValueError(f"a pause needs at least one cycle: {entry}")
        for frame in np.atleast_1d(entry["frame"]).tolist():
            if not 0 <= frame < len(frame_start):
                raise ValueError(f"pause frame {frame} is not in the scene")
            end = frame_start[frame + 1] if frame + 1 < len(frame_start) else beat_count
            for line in np.atleast_1d(entry.get("line", 0)).tolist():
                beat = int(entry.get("beat", 0))
                if not 0 <= beat < line_length[frame]:
                    raise ValueError(f"pause beat {beat} is outside the line: {entry}")
                index = beat_index({"frame": frame, "line": line, "beat": beat}, frame_start, line_length)
                if not frame_start[frame] <= index < end:
                    raise ValueError(f"pause line {line} is not in frame {frame}")
                if index in pauses:
                    raise ValueError(f"two pauses before beat {index} of the stream")
                pauses[index] = cycles
    return ",".join(f"{index}:{cycles}" for index, cycles in sorted(pauses.items()))


def register_address(name_or_address):
    if isinstance(name_or_address, str):
        return regs.ADDRESS[name_or_address]
    return int(name_or_address)


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


def bus_operations(case, fields, frame_start, line_length):
    """Register accesses as (beat, kind, address, data, extra) in the order the testbench makes them.

    W is a write (extra is the strobe), S a write accepted in the cycle of the beat itself, R a read
    (data is the expected value, extra the compared bits) and I a wait for o_irq at level data.
    """
    program_at = int(case.get("program_at", 0))
    program = regs.SHADOWED[1:] + (regs.SHADOWED[:1] if "program_at" not in case else ())
    shadow = regs.RegisterFile()
    items = [(program_at, 0, {"program": name}) for name in program]
    for item in case.get("writes", []):
        index = beat_index(item["at"], frame_start, line_length)
        items.append((index, 1 if item.get("sof") else 0, item))
    items.sort(key=lambda entry: (entry[0], entry[1]))

    # Follow the shadow set in stream order, so reads and merged writes see every earlier write
    operations = []
    for index, _, item in items:
        placed = []
        if "program" in item:
            address = regs.ADDRESS[item["program"]]
            placed.append((index, "W", address, regs.register_value(fields, item["program"]), 0xF))
        elif "set" in item:
            current = dict(shadow.shadow)
            current.update(update_fields({}, item["set"]))
            registers = touched_registers(item["set"])
            if item.get("sof") and len(registers) != 1:
                raise ValueError("a write placed on a beat sets fields of one register only")
            for register in registers:
                kind = "S" if item.get("sof") else "W"
                placed.append((index, kind, regs.ADDRESS[register], regs.register_value(current, register), 0xF))
        elif "addr" in item:
            kind = "S" if item.get("sof") else "W"
            placed.append((index, kind, register_address(item["addr"]), int(item["data"]), int(item.get("strb", 0xF))))
        elif "read" in item:
            address = register_address(item["read"])
            expect = item.get("expect")
            if expect is None:
                register = regs.REGISTER_AT.get(address & 0xFC)
                if register not in ("ID", "IRQ_ENABLE") + regs.SHADOWED:
                    raise ValueError(f"a read of {register} needs an expect value")
                expect = shadow.read(address & 0xFC)
            placed.append((index, "R", address, int(expect), int(item.get("mask", 0xFFFFFFFF))))
        elif "irq" in item:
            placed.append((index, "I", 0, int(item["irq"]), 0))
        else:
            raise ValueError(f"register access not understood: {item}")
        for _, kind, address, data, strobe in placed:
            if kind in "WS":
                shadow.write(address & 0xFC, data, strobe)
        operations.extend(placed)
    return operations


def model_writes(operations):
    """The writes as the model sees them: aligned, merged over the strobes, and a write placed on
    a beat moved after it, because a write in the cycle of a start of frame misses that commit."""
    shadow = regs.RegisterFile()
    writes = []
    for index, kind, address, data, extra in operations:
        if kind not in "WS":
            continue
        word = address & 0xFC
        register = regs.REGISTER_AT.get(word)
        if register in regs.SHADOWED:
            mask = strobe_mask(extra)
            data = (regs.register_value(shadow.shadow, register) & ~mask) | (data & mask)
        shadow.write(word, data)
        writes.append((index + 1 if kind == "S" else index, word, data))
    writes.sort(key=lambda write: write[0])
    return writes


def build(case, out_dir):
    name = case["name"]
    register_spec = case.get("registers", {})
    sensor = case.get("sensor", {})
    width = int(sensor.get("width", register_spec.get("width", 64)))
    height = int(sensor.get("height", register_spec.get("height", 64)))
    if width % 4:
        raise ValueError("sensor width must be a multiple of 4")
    fields = register_fields(register_spec, width, height)
    scene = Scene(case, width, height)
    edits = case.get("stream", {}).get("edits", [])
    log(f"{name}: {width}x{height}, {scene.frames} frames, {len(scene.population.x)} particles at start")

    # Render frames and assemble the sensor stream
    beats = []
    frame_start = []
    truth = []
    beats_per_line = width // 4
    line_length = []
    frame_width = []
    frame_height = []
    changes = {change["frame"]: change for change in sensor.get("changes", [])}
    for frame in range(scene.frames):
        if frame:
            scene.step()
        scene.frame = frame
        if frame in changes:
            scene.width = int(changes[frame].get("width", scene.width))
            scene.height = int(changes[frame].get("height", scene.height))
            width, height = scene.width, scene.height
            beats_per_line = width // 4
        line_length.append(beats_per_line)
        frame_edits = [edit for edit in edits if edit["frame"] == frame]
        extra = max([edit["lines"] for edit in frame_edits if edit["kind"] == "extra_lines"] + [0])
        image = scene.render(height)
        if extra:
            image = np.vstack([image, scene.render(height + extra)[height:]])
        frame_start.append(len(beats))
        beats.extend(frame_beats(image, frame_edits))
        truth.append(scene.truth(frame))
        frame_width.append(width)
        frame_height.append(height)
        if frame % 8 == 7 or frame == scene.frames - 1:
            log(f"{name}: rendered frame {frame}, {len(beats)} beats so far")

    # Place the register accesses, then write the case folder
    operations = bus_operations(case, fields, frame_start, line_length)
    writes = model_writes(operations)
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "beats.txt"), "w") as handle:
        handle.write("".join(f"{tdata:010x} {tuser} {tlast}\n" for tdata, tuser, tlast in beats))
    with open(os.path.join(out_dir, "regs.txt"), "w") as handle:
        handle.write("".join(f"{index} {address:02x} {data:08x}\n" for index, address, data in writes))
    with open(os.path.join(out_dir, "actions.txt"), "w") as handle:
        handle.write("".join(f"{index} {kind} {address:02x} {data:08x} {extra:08x}\n"
                             for index, kind, address, data, extra in operations))
    reason = case.get("tb", {}).get("compare_reason")
    if reason:
        with open(os.path.join(out_dir, "compare_reason.txt"), "w") as handle:
            handle.write(" ".join(str(reason).split()) + "\n")

    # Leave linking time after each frame unless the case sets its own blanking
    knobs = dict(TB_DEFAULTS)
    busiest = max(len(part["id"]) for part in truth)
    knobs["vblank"] = LINK_CYCLES_PER_PARTICLE * busiest + 1000
    knobs.update(case.get("tb", {}))
    knobs.pop("compare_reason", None)
    pauses = knobs.pop("pauses", None)
    if pauses:
        knobs["pauses"] = pause_list(pauses, frame_start, line_length, len(beats))
    knobs["seed"] = named_seed(knobs.get("seed", name)) if isinstance(knobs.get("seed", name), str) else knobs["seed"]
    if "max_cycles" not in knobs:
        stretch = 100 / max(100 - float(knobs["stall_pct"]), 1)
        sensor_cycles = len(beats) * stretch + scene.frames * (height * knobs["hblank"] + knobs["vblank"])
        sensor_cycles += sum(int(pause.split(":")[1]) for pause in knobs.get("pauses", "").split(",") if pause)
        knobs["max_cycles"] = int(4 * sensor_cycles + 20000 * scene.frames + 200000)
    with open(os.path.join(out_dir, "tb.txt"), "w") as handle:
        handle.write("".join(f"+{knob}={value}\n" for knob, value in knobs.items()))

    merged = {key: np.concatenate([part[key] for part in truth]) for key in truth[0]}
    np.savez_compressed(
        os.path.join(out_dir, "truth.npz"),
        width=np.array(frame_width),
        height=np.array(frame_height),
        frames=scene.frames,
        frame_start=np.array(frame_start),
        **merged,
    )
    log(f"{name}: wrote {len(beats)} beats, {len(writes)} register writes, {len(merged['id'])} truth points to {out_dir}")


def load_case(path):
    with open(path) as handle:
        case = yaml.safe_load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    if "description" not in case:
        raise ValueError(f"{path}: a case needs a description")
    return case


def main():
    parser = argparse.ArgumentParser(description="Write the sensor beats, register writes and truth of one case.")
    parser.add_argument("--case", required=True, help="case file (YAML)")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()
    build(load_case(args.case), args.out)


if __name__ == "__main__":
    main()
