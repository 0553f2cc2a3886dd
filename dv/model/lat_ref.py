"""Latina-PMC epoch-loop reference model."""

import numpy as np

# Block sizes
NCORE = 64
NCLUSTER = 16
NGROUP = 4
NRAIL = 4
NPSTATE = 16
NEVENT = 8
NLIMIT = 23
NSLOT = 256
EPOCH_CYCLES = 1024
TLM_SLOT_BASE = 16

MW_MAX = (1 << 20) - 1
HEADROOM_MAX = (1 << 23) - 1
HEADROOM_MIN = -(1 << 23)
CAP_FRAC = 12
BIND_NONE = 31

# Guardband levels, level 0 at scale 1.0 with 10 fractional bits
GB_LEVELS = 4
GB_UNIT = 1024


def build_sizes(variant):
    """Return (NF, NV, NA) for a build."""
    if variant == "rail":
        return 16, 4, 16
    if variant == "ivr":
        return 64, 64, 64
    raise ValueError(f"unknown variant {variant}")


def clamp(value, low, high):
    return min(max(value, low), high)


# Telemetry slots


def slot_cycle(core, beat):
    """Epoch cycle of a beat at the core port."""
    return TLM_SLOT_BASE + 4 * core + beat


def slot_of_cycle(cycle):
    """Return (core, beat) whose slot is this epoch cycle, or None."""
    s = cycle - TLM_SLOT_BASE
    if 0 <= s < NSLOT:
        return s >> 2, s & 3
    return None


# Power estimator


def gb_scale_of(gb_scale, level, row):
    """Weight scale of a P-state row at a guardband level."""
    if level == 0 or gb_scale is None:
        return GB_UNIT
    return int(gb_scale[level - 1][row]) & 0xFFF


def blend_weight(weight, old_idx, new_idx, n_old, old_scale=GB_UNIT, new_scale=GB_UNIT):
    """Blended weight row (8 events) for one voltage report.

    Each row is first scaled at its own (index, level) pair, so with both
    scales at 1.0 this is the plain blend of the 12-bit rows.
    """
    n_old = min(int(n_old), EPOCH_CYCLES)
    w_old = (np.asarray(weight[old_idx], dtype=np.int64) * int(old_scale)) >> 10
    w_new = (np.asarray(weight[new_idx], dtype=np.int64) * int(new_scale)) >> 10
    return (w_old * n_old + w_new * (EPOCH_CYCLES - n_old)) >> 10


def leak_core(leak, vcode, therm):
    """Bilinear leakage of one core in table units."""
    i = vcode >> 4
    fv = vcode & 0xF
    j = therm >> 7
    ft = therm & 0x7F
    i1 = min(i + 1, 15)
    j1 = min(j + 1, 7)
    acc = (int(leak[i][j]) * (16 - fv) * (128 - ft)
           + int(leak[i1][j]) * fv * (128 - ft)
           + int(leak[i][j1]) * (16 - fv) * ft
           + int(leak[i1][j1]) * fv * ft)
    return acc >> 11


def estimate(variant, counts, vrep, present, therm, est_cfg):
    """Epoch power of one counted epoch.

    counts: (64, 8) event counts as delivered (zero for absent or missing).
    vrep: per voltage domain dict with old_idx, new_idx, n_old, vcode, and
    optionally old_level and new_level (0 when left out).
    present: 64 booleans, core not gated at the snapshot.
    therm: 16 thermal codes from the snapshot.
    Returns dict with total_mw, dyn_mw, leak_mw and the raw sums.
    """
    _, nv, _ = build_sizes(variant)
    cores_per_v = NCORE // nv
    weight = est_cfg["weight"]
    leak = est_cfg["leak"]
    gb_scale = est_cfg.get("gb_scale")
    dyn_acc = 0
    leak_sum = 0
    for core in range(NCORE):
        rep = vrep[core // cores_per_v]
        old_scale = gb_scale_of(gb_scale, rep.get("old_level", 0), rep["old_idx"])
        new_scale = gb_scale_of(gb_scale, rep.get("new_level", 0), rep["new_idx"])
        w = blend_weight(weight, rep["old_idx"], rep["new_idx"], rep["n_old"],
                         old_scale, new_scale)
        dyn_acc += int(np.dot(np.asarray(counts[core], dtype=np.int64), w))
        if present[core]:
            leak_sum += leak_core(leak, rep["vcode"], therm[core >> 2])
    dyn_mw = min((dyn_acc * est_cfg["dyn_scale"]) >> 24, MW_MAX)
    leak_mw = min((leak_sum * est_cfg["leak_scale"]) >> 16, MW_MAX)
    total_mw = min(dyn_mw + leak_mw, MW_MAX)
    return {"total_mw": total_mw, "dyn_mw": dyn_mw, "leak_mw": leak_mw,
            "dyn_acc": dyn_acc, "leak_sum": leak_sum}


# Limit averager


AVG_FRAC = 8
AVG_STATE_MASK = (1 << 28) - 1


class Averager:
    """Fast, short and long windows, one update per epoch."""

    def __init__(self):
        self.short_state = 0
        self.long_state = 0
        self.fast_mw = 0

    @staticmethod
    def step(state, p_mw, shift):
        diff = (p_mw << AVG_FRAC) - state
        nxt = state + (diff >> shift)
        assert 0 <= nxt <= AVG_STATE_MASK, "averager state out of range"
        return nxt

    def update(self, p_mw, short_shift, long_shift):
        self.fast_mw = p_mw
        self.short_state = self.step(self.short_state, p_mw, short_shift)
        self.long_state = self.step(self.long_state, p_mw, long_shift)
        return self.outputs()

    def outputs(self):
        return {"fast_mw": self.fast_mw,
                "short_mw": self.short_state >> AVG_FRAC,
                "long_mw": self.long_state >> AVG_FRAC}


# Window boundaries


class Window:
    """Boundary schedule of one window with committed lengths."""

    def __init__(self, reset_len):
        self.length = reset_len
        self.last = 0
        self.next = reset_len * EPOCH_CYCLES

    def boundary(self, new_len=None):
        """Advance at a boundary cycle, with the length in force after it."""
        if new_len is not None:
            self.length = new_len
        self.last = self.next
        self.next = self.last + self.length * EPOCH_CYCLES
        return self.last


def window_boundaries(reset_len, commits, horizon):
    """List the boundary cycles up to horizon.

    commits: list of (complete_cycle, new_len) of LIM_COMMIT writes that
    carry a new length. Each applies at the first boundary strictly after
    its completing cycle.
    """
    win = Window(reset_len)
    pending = sorted(commits)
    out = []
    while win.next <= horizon:
        at = win.next
        new_len = None
        while pending and pending[0][0] < at:
            new_len = pending.pop(0)[1]
        win.boundary(new_len)
        out.append(at)
    return out


# Capping controller


def scaled_headroom(diff, gain):
    value = (int(diff) * int(gain)) >> 8
    return clamp(value, HEADROOM_MIN, HEADROOM_MAX)


class CapCtrl:
    """Position-form PI with clamped integrator."""

    def __init__(self):
        self.integ = 0
        self.grant = 0
        self.sat_hi = False
        self.sat_lo = False
        self.headroom = 0
        self.bind = BIND_NONE

    def headrooms(self, avg, cur_latest, therm_latest, cfg, ct_cfg):
        diffs = [cfg["limit_mw"][0] - avg["fast_mw"],
                 cfg["limit_mw"][1] - avg["short_mw"],
                 cfg["limit_mw"][2] - avg["long_mw"]]
        diffs += [ct_cfg["cur_limit"][r] - cur_latest[r] for r in range(NRAIL)]
        diffs += [ct_cfg["therm_limit"][k] - therm_latest[k]
                  for k in range(NCLUSTER)]
        return [scaled_headroom(d, cfg["gain"][i]) for i, d in enumerate(diffs)]

    def update(self, avg, cur_latest, therm_latest, floor_sum, cfg, ct_cfg):
        heads = self.headrooms(avg, cur_latest, therm_latest, cfg, ct_cfg)
        e = HEADROOM_MAX
        bind = BIND_NONE
        for i, h in enumerate(heads):
            if (cfg["limit_en"] >> i) & 1 and (bind == BIND_NONE or h < e):
                e = h
                bind = i
        lo = max(cfg["min_mw"], floor_sum)
        hi = min(cfg["max_mw"], cfg["limit_mw"][0])
        lo = min(lo, hi)
        u = self.integ + cfg["kp"] * e
        g = u >> CAP_FRAC
        self.sat_hi = g > hi
        self.sat_lo = g < lo
        self.grant = clamp(g, lo, hi)
        hold = (self.sat_hi and e > 0) or (self.sat_lo and e < 0)
        integ = self.integ if hold else self.integ + cfg["ki"] * e
        self.integ = clamp(integ, lo << CAP_FRAC, hi << CAP_FRAC)
        self.headroom = e
        self.bind = bind
        return {"grant_mw": self.grant, "integ": self.integ, "headroom": e,
                "bind": bind, "sat_hi": self.sat_hi, "sat_lo": self.sat_lo,
                "heads": heads}


# Budget allocator

ALLOC_WEIGHT_SHIFT = 8
ALLOC_LEVEL_BITS = 24


def domain_cores(variant, present):
    """Present core count per allocation domain."""
    _, _, na = build_sizes(variant)
    per = NCORE // na
    return [sum(1 for c in range(per * k, per * k + per) if present[c])
            for k in range(na)]


def alloc_of_level(level, weight, floor_mw, ceil_mw):
    """Allocation at a level, where a ceiling below the floor loses."""
    return max(floor_mw, min((level * weight) >> ALLOC_WEIGHT_SHIFT, ceil_mw))


def water_level(budget, weights, floors, ceils, live):
    """Successive approximation of the level, MSB first."""
    level = 0
    for bit in reversed(range(ALLOC_LEVEL_BITS)):
        trial = level | (1 << bit)
        total = sum(alloc_of_level(trial, weights[k], floors[k], ceils[k])
                    for k in live)
        if total <= budget:
            level = trial
    return level


def price_table(pcoef, vsq):
    """Per-core price P(q, r) at full activity, in mW."""
    return [[(int(pcoef[q]) * int(vsq[r])) >> 16 for r in range(NPSTATE)]
            for q in range(NPSTATE)]


def vsq_row(cfg, level):
    """Voltage-squared row of a guardband level, ALLOC_VSQ itself at level 0."""
    if level == 0 or cfg.get("vsq_gb") is None:
        return cfg["vsq"]
    return cfg["vsq_gb"][level - 1]


def price_levels(cfg):
    """Price table of every guardband level."""
    return [price_table(cfg["pcoef"], vsq_row(cfg, level)) for level in range(GB_LEVELS)]


def price_level(decided, acknowledged):
    """Level at which the allocator prices a voltage domain in the grant cycle."""
    return [max(int(a), int(b)) for a, b in zip(decided, acknowledged)]


def rail_cost(q, n, rail, price):
    """Rail voltage and rail-priced cost of the four clusters of a rail."""
    members = [k for k in range(4 * rail, 4 * rail + 4) if n[k] > 0]
    r = max((q[k] for k in members), default=0)
    return r, sum(n[k] * price[q[k]][r] for k in members)


class Allocator:
    """Water level, quantization, rail lowering and remainder promotion.

    With rail_ceiling cleared, a rail-build promotion compares only the
    promoted cluster with its ceiling, as the design did before every
    cluster of a raised rail was held to its own. The tests use that rule
    only to find stimulus.
    """

    def __init__(self, variant, rail_ceiling=True):
        self.variant = variant
        self.rail_ceiling = rail_ceiling
        _, _, self.na = build_sizes(variant)
        self.pointer = 0
        self.target = [0] * self.na
        self.floor_sum = 0
        self.floor_limit = False

    def run(self, budget, present, cfg, levels=None):
        """One run. levels gives the price level of every voltage domain (0 when None)."""
        na = self.na
        n = domain_cores(self.variant, present)
        live = [k for k in range(na) if n[k] > 0]
        weights = cfg["weight"]
        floors = cfg["floor_mw"]
        ceils = cfg["ceil_mw"]
        _, nv, _ = build_sizes(self.variant)
        per_v = na // nv
        if levels is None:
            levels = [0] * nv
        tables = price_levels(cfg)
        # price of domain k, and of rail g in the rail build, at its voltage domain's level
        price_of = [tables[levels[k // per_v]] for k in range(na)]
        rail_price = [tables[levels[g]] for g in range(NRAIL)] if self.variant == "rail" else None
        pointer = self.pointer
        self.pointer = (self.pointer + 1) % na

        floor_total = sum(floors[k] for k in live)
        floor_limit = floor_total > budget
        self.floor_sum = min(floor_total, MW_MAX)
        self.floor_limit = floor_limit
        info = {"pointer": pointer, "floor_total": floor_total,
                "floor_limit": floor_limit, "levels": list(levels)}

        if cfg["manual"]:
            self.target = [cfg["manual_target"][k] if n[k] else 0
                           for k in range(na)]
            info["target"] = list(self.target)
            return info

        level = water_level(budget, weights, floors, ceils, live)
        alloc = [alloc_of_level(level, weights[k], floors[k], ceils[k])
                 if n[k] else 0 for k in range(na)]
        q = [0] * na
        for k in live:
            for cand in range(NPSTATE):
                if n[k] * price_of[k][cand][cand] <= alloc[k]:
                    q[k] = cand
        info.update(level=level, alloc=alloc, quant=list(q))
        effective = floor_total if floor_limit else budget

        if self.variant == "rail":
            total = sum(rail_cost(q, n, g, rail_price[g])[1] for g in range(NRAIL))
            for _ in range(15):
                top = max((q[k] for k in live), default=0)
                if total <= effective or top == 0:
                    break
                for k in live:
                    if q[k] == top:
                        q[k] -= 1
                total = sum(rail_cost(q, n, g, rail_price[g])[1]
                            for g in range(NRAIL))
        else:
            total = sum(n[k] * price_of[k][q[k]][q[k]] for k in live)
        info.update(lowered=list(q), total=total, effective=effective)

        promoted = [0] * na
        remainder = effective - total
        info["remainder"] = remainder
        if not floor_limit and remainder >= 0:
            cand = [False] * na
            inc = [0] * na
            eff_ceil = [max(floors[k], ceils[k]) for k in range(na)]
            if self.variant == "rail":
                for g in range(NRAIL):
                    price = rail_price[g]
                    members = list(range(4 * g, 4 * g + 4))
                    members.sort(key=lambda k: (k - pointer) % na)
                    s = list(q)
                    r, cost = rail_cost(s, n, g, price)
                    for k in members:
                        if n[k] and s[k] < 15:
                            trial = list(s)
                            trial[k] += 1
                            r_new, cost_new = rail_cost(trial, n, g, price)
                            own_fits = n[k] * price[s[k] + 1][r_new] <= eff_ceil[k]
                            # a trial that raises the rail must keep every cluster in its ceiling
                            rail_fits = (not self.rail_ceiling or r_new == r or all(
                                n[j] * price[trial[j]][r_new] <= eff_ceil[j]
                                for j in members if n[j]))
                            if own_fits and rail_fits:
                                cand[k] = True
                                inc[k] = max(0, cost_new - cost)
                                s = trial
                                r = r_new
                                cost = cost_new
            else:
                for k in live:
                    if q[k] < 15:
                        price = price_of[k]
                        up = n[k] * price[q[k] + 1][q[k] + 1]
                        if up <= eff_ceil[k]:
                            cand[k] = True
                            inc[k] = max(0, up - n[k] * price[q[k]][q[k]])
            running = 0
            for pos in range(na):
                k = (pointer + pos) % na
                if not cand[k]:
                    continue
                running += inc[k]
                if running > remainder:
                    break
                promoted[k] = 1
            info.update(candidate=cand, increment=inc)
        self.target = [q[k] + promoted[k] if n[k] else 0 for k in range(na)]
        info["target"] = list(self.target)
        if self.variant == "rail":
            info["final_total"] = sum(rail_cost(self.target, n, g, rail_price[g])[1]
                                      for g in range(NRAIL))
        else:
            info["final_total"] = sum(n[k] * price_of[k][self.target[k]][self.target[k]]
                                      for k in live)
        return info
