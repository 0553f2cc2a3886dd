#!/usr/bin/env python3
"""Self-tests of the epoch-loop reference model on hand-worked cases."""

import sys

import numpy as np

import dvfs_gb_ref as gbd
import dvfs_ref as dv
import lat_ref as ref

CHECKS = []


def check(func):
    CHECKS.append(func)
    return func


@check
def blend_weight_quarter():
    weight = np.zeros((16, 8), dtype=np.int64)
    weight[3, :] = 1000
    weight[5, :] = 2000
    # 256 cycles at 1000 and 768 at 2000 is 1750 exactly
    assert list(ref.blend_weight(weight, 3, 5, 256)) == [1750] * 8
    # no change reports n_old 1024 and gives the old row
    assert list(ref.blend_weight(weight, 3, 3, 1024)) == [1000] * 8
    # floor of 1000/1024 * 1 + 2000 * 1023/1024 = 1999.02
    assert ref.blend_weight(weight, 3, 5, 1)[0] == 1999


@check
def leak_bilinear():
    leak = np.full((16, 8), 100, dtype=np.int64)
    assert ref.leak_core(leak, 0x00, 0) == 100
    assert ref.leak_core(leak, 0xFF, 0x3FF) == 100
    leak[2, 0] = 200
    # half way between rows 1 and 2 at column 0
    assert ref.leak_core(leak, 0x18, 0) == 150
    # the last row clamps its upper neighbour to itself
    leak[15, :] = 400
    assert ref.leak_core(leak, 0xF8, 0) == 400
    # a quarter of the way to column 1 from row 2 column 0 (200 to 100)
    assert ref.leak_core(leak, 0x20, 32) == 175


@check
def estimator_small():
    est = {"weight": np.zeros((16, 8), dtype=np.int64),
           "leak": np.zeros((16, 8), dtype=np.int64),
           "dyn_scale": 1 << 8, "leak_scale": 1 << 16}
    est["weight"][0, :] = 16
    est["weight"][1, :] = 32
    counts = np.zeros((64, 8), dtype=np.int64)
    counts[0, :] = 1 << 10
    vrep = [{"old_idx": 0, "new_idx": 1, "n_old": 512, "vcode": 0}
            for _ in range(4)]
    present = [False] * 64
    res = ref.estimate("rail", counts, vrep, present, [0] * 16, est)
    # weight 24, 8 events of 1024 counts, dyn_scale 2^8 then >> 24
    assert res["dyn_acc"] == 8 * 1024 * 24
    assert res["dyn_mw"] == (8 * 1024 * 24 * 256) >> 24 == 3
    assert res["leak_mw"] == 0 and res["total_mw"] == 3
    # leakage counts present cores only and saturates the sum
    est["leak"][:, :] = 0xFFFF
    est["leak_scale"] = 0xFFFF
    present = [True] * 64
    res = ref.estimate("rail", counts, vrep, present, [0] * 16, est)
    assert res["leak_sum"] == 64 * 0xFFFF
    assert res["leak_mw"] == ref.MW_MAX
    assert res["total_mw"] == ref.MW_MAX


@check
def estimator_ivr_domain_per_core():
    est = {"weight": np.zeros((16, 8), dtype=np.int64),
           "leak": np.zeros((16, 8), dtype=np.int64),
           "dyn_scale": 1 << 24, "leak_scale": 0}
    est["weight"][2, 0] = 7
    counts = np.zeros((64, 8), dtype=np.int64)
    counts[:, 0] = 1
    vrep = [{"old_idx": 0, "new_idx": 0, "n_old": 1024, "vcode": 0}
            for _ in range(64)]
    vrep[9] = {"old_idx": 2, "new_idx": 2, "n_old": 1024, "vcode": 0}
    res = ref.estimate("ivr", counts, vrep, [True] * 64, [0] * 16, est)
    assert res["dyn_mw"] == 7


@check
def estimator_worked_example():
    est = {"weight": np.zeros((16, 8), dtype=np.int64),
           "leak": np.full((16, 8), 1000, dtype=np.int64),
           "dyn_scale": 0x8000, "leak_scale": 0}
    est["weight"][2, 0] = 100
    est["weight"][5, 0] = 300
    counts = np.zeros((64, 8), dtype=np.int64)
    counts[0, 0] = 1000
    vrep = [{"old_idx": 2, "new_idx": 5, "n_old": 256, "vcode": 0x38}
            for _ in range(4)]
    res = ref.estimate("rail", counts, vrep, [False] * 64, [0] * 16, est)
    assert res["dyn_acc"] == 250000 and res["dyn_mw"] == 488
    assert ref.leak_core(est["leak"], 0x38, 0x0C0) == 1000


@check
def averager_steps():
    avg = ref.Averager()
    assert avg.update(1000, 1, 3)["short_mw"] == 500
    out = avg.update(1000, 1, 3)
    assert out["short_mw"] == 750 and out["fast_mw"] == 1000
    # long window, shift 3: 125.0 then 234.375
    assert out["long_mw"] == 234
    # a negative difference shifts with floor
    state = (1000 << 8) + 1
    assert ref.Averager.step(state, 0, 3) == state - 32001


@check
def window_schedule():
    assert ref.window_boundaries(4, [], 20000) == [4096, 8192, 12288, 16384]
    # a length committed mid-window applies at the next boundary
    assert ref.window_boundaries(4, [(5000, 2)], 14000) == [4096, 8192,
                                                           10240, 12288]
    # a commit completing on the boundary cycle waits one more boundary
    assert ref.window_boundaries(4, [(8192, 2)], 18000) == [4096, 8192,
                                                           12288, 14336,
                                                           16384]


def cap_cfg(**kw):
    cfg = {"limit_mw": [200000, 180000, 160000], "limit_en": 0x7,
           "gain": [0x100] * 23, "kp": 0x800, "ki": 0x400,
           "min_mw": 0, "max_mw": ref.MW_MAX}
    cfg.update(kw)
    return cfg


CT_CFG = {"cur_limit": [0xFFF] * 4, "therm_limit": [0x3FF] * 16}


@check
def cap_reset_state():
    cap = ref.CapCtrl()
    assert cap.bind == 31 and cap.grant == 0 and cap.integ == 0
    assert cap.headroom == 0 and not cap.sat_hi and not cap.sat_lo


@check
def cap_bind_and_grant():
    cap = ref.CapCtrl()
    avg = {"fast_mw": 150000, "short_mw": 150000, "long_mw": 150000}
    out = cap.update(avg, [0] * 4, [0] * 16, 0, cap_cfg(), CT_CFG)
    # long headroom 10000 binds, grant = 0 + 0.5 * 10000
    assert out["bind"] == 2 and out["headroom"] == 10000
    assert out["grant_mw"] == 5000
    assert out["integ"] == 10000 * 0x400
    out = cap.update(avg, [0] * 4, [0] * 16, 0, cap_cfg(), CT_CFG)
    assert out["grant_mw"] == (2500 * 4096 + 0x800 * 10000) >> 12 == 7500


@check
def cap_worked_example():
    cap = ref.CapCtrl()
    cap.integ = 150000 * 4096
    avg = {"fast_mw": 190000, "short_mw": 0, "long_mw": 0}
    out = cap.update(avg, [0] * 4, [0] * 16, 20000, cap_cfg(limit_en=1),
                     CT_CFG)
    assert out["headroom"] == 10000 and out["grant_mw"] == 155000
    assert not out["sat_hi"] and not out["sat_lo"]
    assert out["integ"] == 624640000


@check
def cap_no_limit_enabled():
    cap = ref.CapCtrl()
    avg = {"fast_mw": 0, "short_mw": 0, "long_mw": 0}
    out = cap.update(avg, [0] * 4, [0] * 16, 0, cap_cfg(limit_en=0), CT_CFG)
    assert out["bind"] == ref.BIND_NONE and out["headroom"] == ref.HEADROOM_MAX
    # grant saturates at the fast limit and integration into it is held
    assert out["grant_mw"] == 200000 and out["sat_hi"]
    assert out["integ"] == 0


@check
def cap_gain_and_tie():
    cap = ref.CapCtrl()
    avg = {"fast_mw": 190000, "short_mw": 170000, "long_mw": 150000}
    # equal headrooms of 10000 bind the lowest index
    out = cap.update(avg, [0] * 4, [0] * 16, 0, cap_cfg(), CT_CFG)
    assert out["bind"] == 0
    # gain 0.5 on the fast limit makes it 5000
    gains = [0x100] * 23
    gains[0] = 0x80
    out = cap.update(avg, [0] * 4, [0] * 16, 0, cap_cfg(gain=gains), CT_CFG)
    assert out["heads"][0] == 5000 and out["bind"] == 0
    # a negative headroom shifts with floor
    assert ref.scaled_headroom(-3, 0x80) == -2
    assert ref.scaled_headroom(1 << 22, 0xFFFF) == ref.HEADROOM_MAX


@check
def cap_floor_clamp_and_recovery():
    cap = ref.CapCtrl()
    over = {"fast_mw": 250000, "short_mw": 250000, "long_mw": 250000}
    for _ in range(5):
        out = cap.update(over, [0] * 4, [0] * 16, 120000, cap_cfg(), CT_CFG)
    # held at the floor sum, integrator clamped, saturated low
    assert out["grant_mw"] == 120000 and out["sat_lo"]
    assert out["integ"] == 120000 << 12
    # a load drop moves the integrator up at once
    low = {"fast_mw": 50000, "short_mw": 50000, "long_mw": 50000}
    out = cap.update(low, [0] * 4, [0] * 16, 120000, cap_cfg(), CT_CFG)
    assert out["integ"] > 120000 << 12
    assert out["grant_mw"] > 120000


@check
def cap_no_wrap_ki_zero():
    cap = ref.CapCtrl()
    avg = {"fast_mw": 0, "short_mw": 0, "long_mw": 0}
    for ki in (0, 1):
        for _ in range(3000):
            out = cap.update(avg, [0] * 4, [0] * 16, 0,
                             cap_cfg(ki=ki, kp=1), CT_CFG)
            assert 0 <= out["integ"] <= 200000 << 12
            assert out["grant_mw"] <= 200000


@check
def water_level_equal():
    weights = [128] * 4
    floors = [0] * 4
    ceils = [0xFFFF] * 4
    level = ref.water_level(40000, weights, floors, ceils, range(4))
    # level * 128 >> 8 rounds down, so 20001 still gives 10000 a domain
    assert level == 20001
    level = ref.water_level(40003, weights, floors, ceils, range(4))
    assert level == 20001
    level = ref.water_level(40004, weights, floors, ceils, range(4))
    assert level == 20003


def alloc_cfg(na, **kw):
    cfg = {"manual": False, "manual_target": [0] * na, "weight": [128] * na,
           "floor_mw": [0] * na, "ceil_mw": [0xFFFF] * na,
           "pcoef": [2 * (1000 + 100 * q) for q in range(16)],
           "vsq": [32768] * 16}
    cfg.update(kw)
    return cfg


@check
def alloc_ceiling_below_floor():
    # the floor wins at every level
    assert ref.alloc_of_level(0, 128, 5000, 3000) == 5000
    assert ref.alloc_of_level(0xFFFFFF, 128, 5000, 3000) == 5000
    assert ref.alloc_of_level(8000, 128, 1000, 3000) == 3000
    assert ref.alloc_of_level(4000, 0, 1000, 3000) == 1000


@check
def alloc_equal_weights_rotate():
    alloc = ref.Allocator("ivr")
    cfg = alloc_cfg(64)
    # 1303 mW a core quantizes to P3 (1300) and leaves 250 mW, which
    # promotes two cores by 100 mW each from the pointer
    info = alloc.run(64 * 1300 + 250, [True] * 64, cfg)
    assert info["level"] >> 1 == 1303
    assert info["remainder"] == 250
    assert info["target"][:3] == [4, 4, 3] and info["target"][63] == 3
    info = alloc.run(64 * 1300 + 250, [True] * 64, cfg)
    assert info["target"][:4] == [3, 4, 4, 3]
    assert info["final_total"] <= 64 * 1300 + 250


@check
def alloc_floors_exceed():
    alloc = ref.Allocator("ivr")
    cfg = alloc_cfg(64, floor_mw=[2000] * 64)
    info = alloc.run(100000, [True] * 64, cfg)
    assert info["floor_limit"] and alloc.floor_sum == 128000
    assert info["target"] == [10] * 64


@check
def alloc_gated_and_manual():
    alloc = ref.Allocator("rail")
    present = [True] * 64
    for c in range(8, 12):
        present[c] = False
    present[0] = False
    cfg = alloc_cfg(16, floor_mw=[500] * 16)
    info = alloc.run(1000000, present, cfg)
    # cluster 2 is gated, cluster 0 has three cores
    assert info["target"][2] == 0 and alloc.floor_sum == 15 * 500
    assert info["target"][0] == 15 and info["target"][1] == 15
    cfg = alloc_cfg(16, manual=True, manual_target=list(range(16)))
    info = alloc.run(0, present, cfg)
    assert info["target"][:4] == [0, 1, 0, 3] and info["target"][15] == 15
    assert alloc.pointer == 2


@check
def alloc_rail_pricing():
    alloc = ref.Allocator("rail")
    present = [c < 16 for c in range(64)]
    # P(q, r) = 100 (r + 1) per core whatever q
    cfg = alloc_cfg(16, weight=[0] * 16, floor_mw=[6400, 800, 800, 800] +
                    [0] * 12, pcoef=[32768] * 16,
                    vsq=[200 * (r + 1) for r in range(16)])
    info = alloc.run(9000, present, cfg)
    assert info["quant"][:4] == [15, 1, 1, 1]
    # lowering takes the rail from P15 to P4, 16 cores at 500 mW
    assert info["lowered"][:4] == [4, 1, 1, 1] and info["total"] == 8000
    # cluster 0 first would raise the rail and cost 1600, which stops it
    assert info["increment"][:4] == [1600, 0, 0, 0]
    assert info["target"][:4] == [4, 1, 1, 1]
    info = alloc.run(9000, present, cfg)
    assert info["increment"][:4] == [1600, 0, 0, 0]
    assert info["target"][:4] == [4, 2, 2, 2]
    assert info["target"][4:] == [0] * 12 and info["final_total"] == 8000


@check
def alloc_rail_sibling_ceiling():
    present = [c < 16 for c in range(64)]
    # P(q, r) = 100 (r + 1) per core, every cluster at its 800 mW floor is P1
    cfg = alloc_cfg(16, weight=[0] * 16, floor_mw=[800] * 4 + [0] * 12,
                    ceil_mw=[0xFFFF, 800] + [0xFFFF] * 14, pcoef=[32768] * 16,
                    vsq=[200 * (r + 1) for r in range(16)])
    # raising the rail to P2 would price cluster 1 at 1200 mW over its 800
    info = ref.Allocator("rail").run(4800, present, cfg)
    assert info["lowered"][:4] == [1, 1, 1, 1] and info["remainder"] == 1600
    assert info["candidate"][:4] == [False] * 4
    assert info["target"][:4] == [1, 1, 1, 1]
    # the rule that compares only the promoted cluster lifts cluster 1 over
    info = ref.Allocator("rail", rail_ceiling=False).run(4800, present, cfg)
    assert info["increment"][:4] == [1600, 0, 0, 0]
    assert info["target"][:4] == [2, 1, 2, 2]


def engine_with(phase, register, old, new, in_force):
    """One engine with its timeout or gap changed from old to new in a cycle.

    The gap is 100 in a Gap case and 4 otherwise, and the timeout 1000,
    unless written. Rise is entered in cycle 20 and never acknowledged, Fall
    in cycle 31 with the acknowledge seen high from cycle 30 on, and Low in
    cycle 4 with the acknowledge high from reset.
    """
    lines = {"gap": dv.Track(100 if phase == "Gap" else 4), "timeout": dv.Track(1000)}
    lines[register] = dv.Track(old)
    lines[register].set(in_force, new)
    ack = {"Gap": dv.Levels([], []), "Low": dv.Levels([0], [1]),
           "Rise": dv.Levels([], []), "Fall": dv.Levels([30], [1])}[phase]
    requests = [] if phase in ("Gap", "Low") else [(20, None, 0x40)]
    return dv.Engine(phase, ack, requests, [], lines["timeout"], lines["gap"], 2000)


def phase_end_of(engine, phase):
    """Last cycle of the engine's first Gap, or the cycle of its first timeout."""
    if phase == "Gap":
        assert engine.states[1][1] == dv.LOW, engine.states
        return engine.states[1][0] - 1
    return engine.timeouts[0] if engine.timeouts else None


@check
def engine_timing_in_force():
    entries = {"Gap": 0, "Low": 4, "Rise": 20, "Fall": 31}
    for phase, entry in entries.items():
        spent = 40
        in_force = entry + spent
        own, other = ("gap", "timeout") if phase == "Gap" else ("timeout", "gap")
        cases = [(150, entry + 149), (60, entry + 59), (spent, in_force), (spent - 30, in_force),
                 (0, in_force)]
        for new, end in cases:
            engine = engine_with(phase, own, 100, new, in_force)
            seen = phase_end_of(engine, phase)
            assert seen == end, (phase, new, seen, end)
            if phase != "Gap":
                assert engine.state_at(end) == phase, (phase, new, engine.states)

        # the register that does not time the phase leaves its end alone
        fixed = 100 if phase == "Gap" else 1000
        for new in (150, 60, spent, 0):
            engine = engine_with(phase, other, 1000 if phase == "Gap" else 4, new, in_force)
            seen = phase_end_of(engine, phase)
            assert seen == entry + fixed - 1, (phase, other, new, seen)

    # a raise in force in the last cycle of the old value, and the value at entry without a write
    engine = engine_with("Rise", "timeout", 100, 150, 119)
    assert engine.timeouts[0] == 169 and engine.predicted[20] == (170, 0x40, "start")
    engine = engine_with("Rise", "timeout", 100, 100, 60)
    assert engine.timeouts[0] == 119 and engine.predicted[20] == (120, 0x40, "start")
    engine = engine_with("Fall", "timeout", 100, 100, 60)
    assert engine.acks == [(30, 0x40, "start")] and engine.timeouts[0] == 130

    # a gap written inside Rise times the Gap after its timeout
    engine = engine_with("Rise", "gap", 4, 30, 60)
    gaps = [cycle for cycle, state in engine.states if state == dv.GAP]
    assert engine.timeouts[0] == 1019 and gaps[1] == 1020, (engine.timeouts, engine.states)
    assert [state for cycle, state in engine.states if cycle == 1050] == [dv.LOW], engine.states


def reset_segment_lines(variant, hdr, release_tick, leak, next_reset):
    """Log lines of one reset segment whose epoch 1 results come from the model at reset."""
    import ep_log

    _, nv, na = ref.build_sizes(variant)
    epoch = ref.EPOCH_CYCLES
    therm_code = 100

    # Give every core the same leakage from epoch 1 on
    writes = [("EST_LEAK_SCALE", 0, 0x8000)] + [("EST_LEAK", k, leak) for k in range(128)]
    writes.append(("LIM_COMMIT", 0, 1))
    wr = [{"cycle": 10 + 2 * i, "addr": hdr.addr(name, k), "data": data, "strb": 0xF,
           "slverr": 0} for i, (name, k, data) in enumerate(writes)]
    model = ep_log.RegisterModel(hdr)
    model.replay(wr, 2 * epoch)
    regs = model.at(epoch + 1)
    present = [True] * ref.NCORE
    counts = [[0] * ref.NEVENT for _ in range(ref.NCORE)]
    vrep = [{"old_idx": 0, "new_idx": 0, "n_old": ref.EPOCH_CYCLES,
             "vcode": ep_log.vf_table(regs)[0][0]}] * nv
    therm = [therm_code] * 16

    # Run the chain of one epoch from reset
    est = ref.estimate(variant, counts, vrep, present, therm, ep_log.est_cfg(regs))
    avg = ref.Averager().update(est["total_mw"] & ref.MW_MAX, regs["AVG_SHORT_SHIFT"][0] & 0xF,
                                regs["AVG_LONG_SHIFT"][0] & 0xF)
    cap = ref.CapCtrl()
    reset_cap = {"CAP_GRANT_MW": cap.grant, "CAP_HEADROOM": cap.headroom & 0xFFFFFFFF,
                 "CAP_INTEG_LO": cap.integ & 0xFFFFFFFF,
                 "CAP_INTEG_HI": (cap.integ & (1 << 64) - 1) >> 32,
                 "CAP_STATUS": cap.bind | (int(cap.sat_hi) << 8) | (int(cap.sat_lo) << 9)}
    out = cap.update(avg, [0] * 4, therm, 0, ep_log.cap_cfg(regs), ep_log.ct_cfg(regs))
    alloc = ref.Allocator(variant)
    info = alloc.run(out["grant_mw"], present, ep_log.alloc_cfg(regs))
    integ = out["integ"] & (1 << 64) - 1
    results = {"RESULT_STATUS": 0xF, "EST_TOTAL_MW": est["total_mw"],
               "EST_DYN_MW": est["dyn_mw"], "EST_LEAK_MW": est["leak_mw"],
               "AVG_FAST_MW": avg["fast_mw"], "AVG_SHORT_MW": avg["short_mw"],
               "AVG_LONG_MW": avg["long_mw"], "CAP_GRANT_MW": out["grant_mw"],
               "CAP_INTEG_LO": integ & 0xFFFFFFFF, "CAP_INTEG_HI": integ >> 32,
               "CAP_HEADROOM": out["headroom"] & 0xFFFFFFFF,
               "CAP_STATUS": out["bind"] | (out["sat_hi"] << 8) | (out["sat_lo"] << 9),
               "ALLOC_FLOOR_SUM_MW": alloc.floor_sum, "ALLOC_STATUS": int(alloc.floor_limit)}
    idle = ref.Averager().outputs()
    probe = {"RESULT_STATUS": 0, "EST_TOTAL_MW": 0, "EST_DYN_MW": 0, "EST_LEAK_MW": 0,
             "AVG_FAST_MW": idle["fast_mw"], "AVG_SHORT_MW": idle["short_mw"],
             "AVG_LONG_MW": idle["long_mw"], "ALLOC_FLOOR_SUM_MW": 0, "ALLOC_STATUS": 0,
             **reset_cap}

    # Write the ports and the reads as the bench logs them
    lines = [f"RST {release_tick} 1", "S_PG 0 0000000000000000",
             *(f"WR {release_tick + w['cycle']} {w['addr']:03x} {w['data']:08x} f 1 0"
               for w in wr),
             "S_EP 3 ffffffffffffffff", f"S_EP {ref.EPOCH_CYCLES + 3} ffffffffffffffff"]
    lines += [f"S_THM 500 {k} {therm_code}" for k in range(16)]
    lines += [f"RES 0 {1000 + 2 * i} {name} 0 {value:08x}"
              for i, (name, value) in enumerate(probe.items())]
    cycle = ref.EPOCH_CYCLES + 700
    for name, value in results.items():
        lines.append(f"RES 1 {cycle} {name} 0 {value:08x}")
        cycle += 2
    for k in range(na):
        lines.append(f"RES 1 {cycle} ALLOC_TARGET {k} {info['target'][k]:08x}")
        cycle += 2
    lines.append(f"EPEND {cycle}")
    if next_reset is not None:
        lines.append(f"RST {next_reset} 0")
    return [line + "\n" for line in lines], avg


@check
def ep_check_every_reset_segment():
    import contextlib
    import io
    import os
    import tempfile

    import ep_check
    import regs_header

    variant = "rail"
    hdr = regs_header.load(variant)
    meta = {"check": {}}
    ticks = [9, 3000, 6000]
    lines = []
    averages = []
    for number, (tick, leak) in enumerate(zip(ticks, (300, 900, 600))):
        cut = ticks[number + 1] - 1 if number + 1 < len(ticks) else None
        segment, avg = reset_segment_lines(variant, hdr, tick, leak, cut)
        lines += segment
        averages.append(avg)

    # A model carried over the resets would give other averages in the last segment
    carried = ref.Averager()
    for avg in averages:
        out = carried.update(avg["fast_mw"], hdr.reset("AVG_SHORT_SHIFT"),
                             hdr.reset("AVG_LONG_SHIFT"))
    assert out != averages[2] and averages[2]["fast_mw"] > 0, (out, averages[2])

    def run(text):
        handle, path = tempfile.mkstemp(suffix=".log")
        with os.fdopen(handle, "w") as out:
            out.write("".join(text))
        try:
            with contextlib.redirect_stdout(io.StringIO()):
                return ep_check.check_segments(path, hdr, meta, variant)
        finally:
            os.unlink(path)

    # Every segment of the clean log passes
    checkers = run(lines)
    assert len(checkers) == 3
    assert all(c.checked > 30 for c in checkers), [c.checked for c in checkers]
    assert [c.failures for c in checkers] == [[], [], []], [c.failures for c in checkers]

    # One grant after the second reset is off by 1 mW
    wrong = list(lines)
    place = [i for i, line in enumerate(wrong) if line.startswith("RES 1 ")
             and " CAP_GRANT_MW " in line][2]
    fields = wrong[place].split()
    grant = int(fields[5], 16)
    wrong[place] = " ".join(fields[:5] + [f"{grant + 1:08x}"]) + "\n"
    checkers = run(wrong)
    assert [len(c.failures) for c in checkers[:2]] == [0, 0]
    assert checkers[2].failures == [f"segment 2: epoch 1 CAP_GRANT_MW: expected {grant}, "
                                    f"seen {grant + 1}"], checkers[2].failures


# Guardband levels in the epoch loop


@check
def gb_blend_scaled():
    weight = np.zeros((16, 8), dtype=np.int64)
    weight[3, :] = 1000
    weight[5, :] = 2000
    # 1000 at 1.25 is 1250, 2000 * 1100 >> 10 is 2148, and half of each is 1699
    assert list(ref.blend_weight(weight, 3, 5, 512, 1280, 1100)) == [1699] * 8
    # level 0 is exactly 1.0, whatever the table holds
    scale = [[700] * 16, [1280] * 16, [4095] * 16]
    assert ref.gb_scale_of(scale, 0, 3) == 1024
    assert ref.gb_scale_of(scale, 2, 3) == 1280
    assert ref.gb_scale_of(None, 3, 3) == 1024


@check
def gb_estimator_levels():
    est = {"weight": np.zeros((16, 8), dtype=np.int64),
           "leak": np.zeros((16, 8), dtype=np.int64),
           "dyn_scale": 1 << 8, "leak_scale": 1 << 16,
           "gb_scale": [[2048] * 16, [1536] * 16, [1024] * 16]}
    est["weight"][2, :] = 100
    counts = np.zeros((64, 8), dtype=np.int64)
    counts[0, 0] = 1 << 16
    present = [False] * 64
    flat = [{"old_idx": 2, "new_idx": 2, "n_old": 1024, "vcode": 0} for _ in range(4)]
    base = ref.estimate("rail", counts, flat, present, [0] * 16, est)
    # 2^16 counts at weight 100, dyn_scale 2^8, >> 24 gives 100 mW
    assert base["dyn_mw"] == 100
    # a level-only change from 0 to 1 at cycle 256 of the epoch: 256 * 100 + 768 * 200
    moved = [dict(r) for r in flat]
    moved[0].update(old_level=0, new_level=1, n_old=256)
    assert ref.estimate("rail", counts, moved, present, [0] * 16, est)["dyn_mw"] == 175
    # the other domains' levels do not reach core 0
    others = [dict(r, old_level=1, new_level=1) for r in flat]
    others[0] = dict(flat[0])
    assert ref.estimate("rail", counts, others, present, [0] * 16, est)["dyn_mw"] == 100


@check
def gb_alloc_price_levels():
    assert ref.price_level([1, 0, 3], [0, 2, 3]) == [1, 2, 3]
    # level 1 prices a core at 1.5 times the level-0 price, 1500 + 150 q
    cfg = alloc_cfg(64, vsq_gb=[[49152] * 16, [65535] * 16, [65535] * 16])
    levels = [1] + [0] * 63
    info = ref.Allocator("ivr").run(64 * 1300 + 250, [True] * 64, cfg, levels)
    # domain 0 fits no P-state at 1303 mW, so it stays at P0 priced 1500, and its
    # increment of 150 is above the remainder of 50 where the walk starts
    assert info["quant"][0] == 0 and info["quant"][1:] == [3] * 63
    assert info["total"] == 63 * 1300 + 1500 and info["remainder"] == 50
    assert info["target"] == [0] + [3] * 63


@check
def gb_alloc_rail_level():
    present = [c < 16 for c in range(64)]
    # level 2 prices the first rail at 200 (r + 1) per core against 100 (r + 1) at level 0
    cfg = alloc_cfg(16, weight=[0] * 16, floor_mw=[6400, 800, 800, 800] + [0] * 12,
                    pcoef=[32768] * 16, vsq=[200 * (r + 1) for r in range(16)],
                    vsq_gb=[[0] * 16, [400 * (r + 1) for r in range(16)], [0] * 16])
    info = ref.Allocator("rail").run(9000, present, cfg, [2, 0, 0, 0])
    assert info["quant"][:4] == [7, 0, 0, 0]
    # lowering in six rounds to the rail at P1, 16 cores at 400 mW
    assert info["lowered"][:4] == [1, 0, 0, 0] and info["total"] == 6400
    # cluster 0 raises the rail to P2 at a cost of 3200 over the remainder of 2600
    assert info["increment"][:4] == [3200, 0, 0, 0]
    assert info["target"][:4] == [1, 0, 0, 0]
    # another rail's level changes nothing here
    again = ref.Allocator("rail").run(9000, present, cfg, [2, 3, 3, 3])
    assert again["target"] == info["target"]


@check
def gb_codes_and_targets():
    table = [(80 + 8 * q, 64 + 12 * q) for q in range(16)]
    assert gbd.gb_code(table, 3, 2, 5) == 114
    table[15] = (250, 244)
    assert gbd.gb_code(table, 15, 1, 31) == 255 and gbd.gb_code(table, 15, 0, 31) == 250
    # with GB_STEP 31 every level above 0 of P15 saturates at 255, and P11 to P14 at level 3
    assert gbd.pairs_of(table, 255, 31) == [(15, 1), (15, 2)] + [(q, 3) for q in range(11, 16)]
    assert gbd.pairs_of(table, 114, 5) == [(3, 2)]
    levels = [0, 1, 0, 0, 3, 0, 0, 0] + [2] * 8
    assert gbd.domain_levels("rail", levels) == [1, 3, 2, 2]
    assert gbd.domain_levels("ivr", levels)[4:8] == [1] * 4
    assert gbd.cluster_levels(0xE4) == [0, 1, 2, 3] + [0] * 12
    # levels decided at boundary n are loaded in epoch cycle 645 and used from 646
    targets = gbd.LevelTargets({1: [2] * 4, 3: [1] * 4})
    assert targets.at(0, 1024 + 645) == 0 and targets.at(0, 1024 + 646) == 2
    assert targets.at(0, 3 * 1024 + 100) == 2 and targets.at(0, 3 * 1024 + 646) == 1


class FakeEngine:
    def __init__(self, starts, acks, errors):
        self.name = "regulator 0"
        self.starts = starts
        self.acks = acks
        self.errors = errors
        self.states = []


@check
def gb_domain_levels():
    table = [(80 + 8 * q, 64 + 12 * q) for q in range(16)]
    targets = gbd.LevelTargets({1: [2] * 4, 2: [1] * 4, 3: [1] * 4, 4: [0] * 4})
    guard = gbd.Guard(0, targets, lambda cycle: 5)

    def domain(engine):
        return dv.Domain(engine, lambda cycle: table, 0, 0, min,
                         lambda cycle, mode, held, bound: {3}, guard)

    boot = 1024 + 700
    level_only = 2 * 1024 + 700
    engine = FakeEngine([(boot, 114), (level_only, 109)],
                        [(boot + 80, 114, "start"), (level_only + 40, 109, "start")], [])
    moves = domain(engine)
    assert not moves.problems, moves.problems
    assert moves.starts == {boot: 3, level_only: 3}
    assert moves.start_levels == {boot: 2, level_only: 1}
    assert moves.level.at(boot + 80) == 0 and moves.level.at(boot + 81) == 2
    assert moves.level.at(level_only + 41) == 1 and moves.index.at(level_only + 41) == 3
    # a start that carries level 2 where the target is 1 names no P-state
    wrong = domain(FakeEngine([(level_only, 114)], [], []))
    assert wrong.starts == {level_only: None} and len(wrong.problems) == 1
    # the recovery after an error keeps the level of the failed move, here 1 against target 0
    failed = 3 * 1024 + 700
    fresh = 5 * 1024 + 200
    engine = FakeEngine([(boot, 114), (failed, 117), (fresh, 117)],
                        [(boot + 80, 114, "start"), (fresh + 60, 117, "start")],
                        [[failed + 1300, fresh - 120]])
    recovered = domain(engine)
    assert not recovered.problems, recovered.problems
    assert recovered.start_levels[fresh] == 1 and recovered.mode.at(fresh) == "fresh"
    assert recovered.level.at(fresh + 61) == 1 and recovered.index.at(fresh + 61) == 4


def main():
    failed = 0
    for func in CHECKS:
        try:
            func()
            print(f"model self-test {func.__name__}: pass", flush=True)
        except AssertionError as err:
            failed += 1
            print(f"model self-test {func.__name__}: FAIL {err}", flush=True)
    print(f"model self-tests: {len(CHECKS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
