#!/usr/bin/env python3
"""Self-tests of the early droop warning model on hand-worked cases."""

import sys

import selftest
import warn_ref as wr

SUITE = selftest.Suite("warning")
check = SUITE.check
run_checks = SUITE.run
QUIET = [0] * wr.NCLUSTER
LEVELS = [0] * wr.NGROUP


def settings(**fields):
    cfg = wr.Settings()
    for name, value in fields.items():
        setattr(cfg, name, value)
    return cfg


def run(unit, cfg, cycles, rate_of=None, level_of=None, cross_of=None, start=0):
    """Step the unit and give what a read set up in each cycle sees, by cycle."""
    seen = {}
    for u in range(start, start + cycles):
        seen[u] = {"flag": list(unit.flag), "fast": list(unit.fast), "slow": list(unit.slow),
                   "blank": list(unit.blank), "pulses": [list(p) for p in unit.pulses],
                   "counters": {name: list(v) for name, v in unit.counters.items()}}
        rate = rate_of(u) if rate_of else 0
        rates = rate if isinstance(rate, list) else [rate] * wr.NCLUSTER
        level = level_of(u) if level_of else LEVELS
        cross = cross_of(u) if cross_of else QUIET
        seen[u]["irq"] = unit.step(rates, cfg, cross, level)
    return seen


@check
def average_shift_two():
    # 60 << 6 from zero, then 3840 - 960 + 3840
    assert wr.average_next(0, 60, 2) == 3840
    assert wr.average_next(3840, 60, 2) == 6720
    # 6720 >> 2 is 1680, a fall to rate 0 takes it away
    assert wr.average_next(6720, 0, 2) == 5040


@check
def average_shift_five_and_seven():
    # rate 8 at shift 5 adds 8 << 3 and takes the floor of A / 32
    assert wr.average_next(0, 8, 5) == 64
    assert wr.average_next(64, 8, 5) == 126
    assert wr.average_next(126, 8, 5) == 187
    # shift 7: 100 >> 7 is 0, and rate 1 adds 2
    assert wr.average_next(100, 1, 7) == 102
    assert wr.average_next(15360, 0, 7) == 15240


@check
def average_shift_zero_is_latest_rate():
    assert wr.average_next(5000, 7, 0) == 1792
    assert wr.average_next(0, 60, 0) == 15360
    assert wr.average_next(15360, 0, 0) == 0


@check
def average_saturated_value():
    for shift in range(8):
        assert wr.average_next(wr.AVG_MAX, 60, shift) == wr.AVG_MAX, shift
        # every value from 0 to 15360 stays in range at the top rate
        top = max(wr.average_next(a, 60, shift) for a in range(wr.AVG_MAX + 1))
        assert top == wr.AVG_MAX, (shift, top)


@check
def average_climbs_to_saturation():
    # from 0 at the top rate every shift reaches AVG_MAX, never passes it and fits the WARN_AVG field
    field = wr.REGISTERS["WARN_AVG"][3] & 0xFFFF
    for shift in range(8):
        value = 0
        steps = 0
        while value != wr.AVG_MAX and steps < 64 << shift:
            value = wr.average_next(value, 60, shift)
            steps += 1
            assert value <= wr.AVG_MAX and value & field == value, (shift, steps, value)
        assert value == wr.AVG_MAX, (shift, steps, value)


@check
def average_settles_below_a_step():
    # A value that is not a multiple of 2^s stays above 256 r by less than 2^s
    assert wr.average_next(256 * 10 + 3, 10, 2) == 256 * 10 + 3
    assert wr.average_next(256 * 10 + 4, 10, 2) == 256 * 10 + 3


@check
def slow_shift_effective():
    assert wr.slow_shift_effective(2, 5) == 5
    assert wr.slow_shift_effective(3, 1) == 4
    assert wr.slow_shift_effective(0, 0) == 1
    assert wr.slow_shift_effective(3, 7) == 7
    cfg = wr.Settings()
    assert (cfg.fast_shift, cfg.slow_shift) == (2, 5)
    # fast 3 over slow 2 makes the slow average use 4
    unit = wr.WarnUnit()
    cfg = settings(fast_shift=3, slow_shift=2)
    seen = run(unit, cfg, 4, rate_of=lambda u: 0 if u < 2 else 16)
    # sample 2 reaches the averages in cycle 3, visible in 4
    assert unit.fast[0] == 16 << 5 and unit.slow[0] == 16 << 4, (unit.fast[0], unit.slow[0])
    assert seen[3]["fast"][0] == 0


@check
def averages_load_first_rate():
    unit = wr.WarnUnit()
    cfg = wr.Settings()
    seen = run(unit, cfg, 4, rate_of=lambda u: 40 if u == 0 else 12)
    # W1 is valid from cycle 1, the averages load 256 r(0) and show it in cycle 2
    assert seen[1]["fast"][0] == 0 and seen[1]["slow"][0] == 0
    assert seen[2]["fast"][0] == seen[2]["slow"][0] == 10240
    # cycle 2 updates with r(1) = 12: 10240 - 2560 + 768 and 10240 - 320 + 96
    assert seen[3]["fast"][0] == 8448 and seen[3]["slow"][0] == 10016


@check
def reset_settings_and_page():
    cfg = wr.Settings()
    assert cfg.enable == 0 and cfg.level == 2 and cfg.hold == 64 and cfg.blank == 256
    assert cfg.window == 128 and cfg.rise == [8] * 16 and cfg.rearm == [4] * 16
    # a strobed byte lane only
    cfg.write(0x1040 + 4 * 3, 0xFFFF_FF01, 0b0001)
    assert cfg.rise[3] == 1 and cfg.rearm[3] == 4
    cfg.write(0x100C, 0x0000_0077, 0xF)
    assert (cfg.fast_shift, cfg.slow_shift) == (3, 7)
    assert len(wr.WORDS) == 7 + 16 + 1 + 16 + 48


@check
def header_agrees():
    import regs_header
    for variant in ("rail", "ivr"):
        problems = wr.header_mismatches(regs_header.load(variant).regs)
        assert not problems, problems


@check
def refusals():
    assert wr.refusal(0x101C, False, 1, False, 0) == "unmapped"
    assert wr.refusal(0x1084, True, 1, False, 0) == "unmapped"
    assert wr.refusal(0x11C0, False, 1, False, 0) == "unmapped"
    assert wr.refusal(0x13FC, False, 1, False, 0) == "unmapped"
    assert wr.refusal(0x1400, False, 1, False, 0) == "unmapped"
    assert wr.refusal(0x3FFC, True, 1, False, 0) == "unmapped"
    assert wr.refusal(0x1080, False, 0, False, 0) is None
    assert wr.refusal(0x1080, True, 1, False, 0) == "read-only"
    assert wr.refusal(0x10C4, True, 1, False, 0) == "read-only"
    assert wr.refusal(0x1000, True, 1, False, 1) == "locked"
    assert wr.refusal(0x1000, True, 0, False, 0) == "unprivileged"
    assert wr.refusal(0x1000, False, 1, False, 1) is None
    assert wr.refusal(0x1100, True, 1, False, 1) is None
    assert wr.refusal(0x11BC, True, 0, False, 0) == "unprivileged"
    assert wr.refusal(0x1000, False, 1, True, 0) == "no setup phase"


@check
def trip_timing():
    # Fast shift 0 and slow 7 make a step of 40 a rise of 39 at once
    unit = wr.WarnUnit()
    cfg = settings(enable=1, fast_shift=0, slow_shift=7, hold=10)
    seen = run(unit, cfg, 20, rate_of=lambda u: 40 if u >= 5 else 0)
    first = min(u for u in seen if seen[u]["flag"][0])
    # sample 5: W1 in 6, W2 in 7, decision in 7, flag in 8, pulse in 9, counter and interrupt in 10
    assert first == 8, first
    assert seen[7]["fast"][0] == 10240 and seen[7]["slow"][0] == 80
    assert [u for u in seen if seen[u]["pulses"][0][0]] == [9]
    assert [u for u in seen if seen[u]["irq"]] == [9]
    assert seen[9]["counters"]["WARN_COUNT"][0] == 0 and seen[10]["counters"]["WARN_COUNT"][0] == 1
    # every cluster saw the same rate
    assert seen[10]["counters"]["WARN_COUNT"] == [1] * 16


@check
def earliest_trip_is_sample_one():
    unit = wr.WarnUnit()
    cfg = settings(enable=1, fast_shift=0, slow_shift=7)
    seen = run(unit, cfg, 8, rate_of=lambda u: 60)
    assert not any(seen[u]["flag"][0] for u in seen), "a constant rate from reset trips"
    unit = wr.WarnUnit()
    seen = run(unit, cfg, 8, rate_of=lambda u: 0 if u == 0 else 60)
    assert min(u for u in seen if seen[u]["flag"][0]) == 4


@check
def hold_and_rearm():
    # hold 2: high for hold + 1 decisions whatever D, then the re-arm
    w, h, tripped = wr.flag_next(0, 0, 2048, 8, 4, False, 2)
    assert (w, h, tripped) == (1, 2, True)
    steps = []
    for _ in range(4):
        w, h, _ = wr.flag_next(w, h, 0, 8, 4, False, 2)
        steps.append((w, h))
    assert steps == [(1, 1), (1, 0), (0, 0), (0, 0)], steps
    # hold 0: the flag stays while D stays at or above 256 A
    w, h, _ = wr.flag_next(0, 0, 2048, 8, 4, False, 0)
    assert (w, h) == (1, 0)
    assert wr.flag_next(w, h, 1024, 8, 4, False, 0)[:2] == (1, 0)
    assert wr.flag_next(w, h, 1023, 8, 4, False, 0)[:2] == (0, 0)
    # the effective re-arm code: 0 is taken as 1, above the rise code as the rise code
    assert wr.flag_next(1, 0, 255, 8, 0, False, 0)[0] == 0
    assert wr.flag_next(1, 0, 256, 8, 0, False, 0)[0] == 1
    assert wr.flag_next(1, 0, 2047, 8, 63, False, 0)[0] == 0
    assert wr.flag_next(1, 0, 2048, 8, 63, False, 0)[0] == 1
    # a negative rise re-arms
    assert wr.flag_next(1, 0, -300, 8, 4, False, 0)[0] == 0
    # a tripped flag is never tripped again and a blanked decision never trips
    assert wr.flag_next(1, 5, 4000, 8, 4, False, 9) == (1, 4, False)
    assert wr.flag_next(0, 0, 4000, 8, 4, True, 9) == (0, 0, False)


@check
def rise_zero_and_disable_release():
    for field in ("rise", "enable"):
        unit = wr.WarnUnit()
        cfg = settings(enable=1, fast_shift=0, slow_shift=7, hold=4000)
        run(unit, cfg, 10, rate_of=lambda u: 60 if u >= 3 else 0)
        assert unit.flag[0] == 1 and unit.hold[0] > 3000
        if field == "rise":
            cfg.rise = [0] + [8] * 15
        else:
            cfg.enable = 0
        seen = run(unit, cfg, 2, rate_of=lambda u: 60, start=10)
        # in force in cycle 10, dropped at its end
        assert seen[10]["flag"][0] == 1 and seen[11]["flag"][0] == 0
        assert unit.hold[0] == 0
        assert seen[11]["flag"][1] == (1 if field == "rise" else 0)


@check
def blanking_edges():
    def first_flag(blank, drop_seen):
        unit = wr.WarnUnit()
        cfg = settings(enable=1, fast_shift=0, slow_shift=7, blank=blank)
        # level 3 until the sequencer shows 2 in cycle drop_seen
        seen = run(unit, cfg, 30, rate_of=lambda u: 60 if u >= 10 else 0,
                   level_of=lambda u: [2 if u >= drop_seen else 3, 0, 0, 0])
        group0 = min(u for u in seen if seen[u]["flag"][0])
        group1 = min(u for u in seen if seen[u]["flag"][4])
        return group0, group1

    # sample 10 is decided in cycle 12, the flag shows in 13
    assert first_flag(0, 11) == (13, 13)
    # a decrease seen in 11 blanks the decisions of 12 to 14, b is 1 in 14, 15 trips
    assert first_flag(3, 11) == (16, 13)
    # a decrease seen in the decision cycle itself does not blank it
    assert first_flag(3, 12) == (13, 13)
    # a decrease seen in 9 blanks 10 to 12 and so the decision of 12 too
    assert first_flag(3, 9) == (13 + 1, 13)
    assert first_flag(3, 8) == (13, 13)


@check
def blanking_reloads():
    unit = wr.WarnUnit()
    cfg = settings(blank=5)
    levels = {0: 4, 1: 3, 2: 3, 3: 2, 4: 2, 5: 2}
    seen = run(unit, cfg, 12, level_of=lambda u: [levels.get(u, 2), 0, 0, 0])
    assert [seen[u]["blank"][0] for u in range(12)] == [0, 0, 5, 4, 5, 4, 3, 2, 1, 0, 0, 0]
    # level(u-1) is taken as 0 in cycle 0, so a start at 4 is no decrease
    assert seen[1]["blank"][0] == 0


def replay_stats(trips, crosses, window, samples):
    c = p = 0
    counts = [0, 0, 0]
    for t in range(samples):
        c, p, hit, unwarned = wr.stats_next(c, p, t in trips, t in crosses, window)
        counts[0] += t in trips
        counts[1] += hit
        counts[2] += unwarned
    return counts


@check
def stats_worked_example():
    # trips at 0 and 40, a crossing at 60, window 100
    assert replay_stats({0, 40}, {60}, 100, 200) == [2, 1, 0]
    # the latest trip is 40: 140 is the last warned crossing, 141 is unwarned
    assert replay_stats({40}, {140}, 100, 200) == [1, 1, 0]
    assert replay_stats({40}, {141}, 100, 200) == [1, 0, 1]
    # each trip earns at most one hit, a second warned crossing counts nowhere
    assert replay_stats({40}, {50, 60}, 100, 200) == [1, 1, 0]


@check
def stats_same_sample():
    # no earlier trip: unwarned, and the new trip keeps its credit
    assert replay_stats({10}, {10, 15}, 100, 50) == [1, 1, 1]
    # an earlier trip warns it, and the new trip earns a hit of its own
    assert replay_stats({0, 10}, {10, 20}, 100, 50) == [2, 2, 0]


@check
def stats_window_zero():
    assert replay_stats({0}, {1}, 0, 10) == [1, 0, 1]
    assert replay_stats({0}, {0, 1, 2}, 0, 10) == [1, 0, 3]
    # window 1 warns the next sample only
    assert replay_stats({0}, {1}, 1, 10) == [1, 1, 0]
    assert replay_stats({0}, {2}, 1, 10) == [1, 0, 1]


@check
def stats_through_unit():
    # a crossing of sample t is o_cross in cycle t + 2, counted with the trip of the same sample
    unit = wr.WarnUnit()
    cfg = settings(enable=1, fast_shift=0, slow_shift=7, window=3)
    crossing = {9: 12, 14: 12, 7: 1}
    cross = lambda u: [1 if crossing.get(u - 2) == k else 0 for k in range(wr.NCLUSTER)]
    seen = run(unit, cfg, 30, rate_of=lambda u: [60 if (u >= 5 and k == 12) else 0 for k in range(16)],
               cross_of=cross)
    count = seen[29]["counters"]
    # cluster 12 trips at sample 5: 9 is 4 samples later (unwarned), 14 is too
    assert count["WARN_COUNT"][12] == 1 and count["WARN_HIT"][12] == 0
    assert count["DRP_UNWARNED"][12] == 2 and count["DRP_UNWARNED"][1] == 1
    # the unwarned pulse of sample 9 leaves in cycle 13 and is read from 14
    assert seen[13]["pulses"][2][12] == 1 and seen[14]["counters"]["DRP_UNWARNED"][12] == 1


@check
def counter_saturation_and_clear():
    unit = wr.WarnUnit()
    cfg = wr.Settings()
    unit.counters["WARN_HIT"][2] = 0xFFFE
    unit.pulses = ([0] * 16, [1 if k == 2 else 0 for k in range(16)], [0] * 16)
    unit.step(QUIET, cfg, QUIET, LEVELS)
    assert unit.counters["WARN_HIT"][2] == 0xFFFF
    unit.pulses = ([0] * 16, [1 if k == 2 else 0 for k in range(16)], [0] * 16)
    unit.step(QUIET, cfg, QUIET, LEVELS)
    assert unit.counters["WARN_HIT"][2] == 0xFFFF
    # a clear and a pulse in one cycle read 1, a clear alone 0
    unit.pulses = ([0] * 16, [1 if k == 2 else 0 for k in range(16)], [0] * 16)
    unit.counters["WARN_COUNT"][2] = 7
    unit.step(QUIET, cfg, QUIET, LEVELS, clears={("WARN_HIT", 2), ("WARN_COUNT", 2)})
    assert unit.counters["WARN_HIT"][2] == 1 and unit.counters["WARN_COUNT"][2] == 0
    assert unit.read("WARN_HIT", 2) == 1


@check
def channel_floor():
    # a warning raise, then a hold at the floor with the dwell at 0
    assert wr.channel_next(0, 0, False, False, False, 0, 2, 4) == (2, 0, "warn")
    assert wr.channel_next(2, 0, False, False, False, 2, 2, 4) == (2, 0, "hold")
    # above the floor the ramp runs down to it
    assert wr.channel_next(5, 2, False, False, False, 5, 2, 4) == (5, 3, "dwell")
    assert wr.channel_next(5, 3, False, False, False, 5, 2, 4) == (4, 0, "step")
    assert wr.channel_next(3, 3, False, False, False, 3, 2, 4) == (2, 0, "step")
    # a trip takes the larger level, with no floor the ramp ends at 0
    assert wr.channel_next(1, 3, True, False, True, 1, 3, 4) == (3, 0, "trip")
    assert wr.channel_next(1, 3, True, False, True, 6, 3, 4) == (6, 0, "trip")
    assert wr.channel_next(1, 0, False, False, False, 1, 0, 0) == (0, 0, "step")
    assert wr.channel_next(0, 0, False, False, False, 0, 0, 1) == (0, 0, "hold")
    # floors by scope
    cfg = settings(level=3)
    flags = [0] * 16
    flags[6] = 1
    assert cfg.floors(flags) == [3, 3, 3, 3]
    cfg.scope_group = 1
    assert cfg.floors(flags) == [0, 3, 0, 0]


@check
def quiet_state():
    unit = wr.WarnUnit()
    cfg = wr.Settings()
    run(unit, cfg, 200, rate_of=lambda u: 37)
    assert unit.quiet([37] * 16, cfg)
    assert not unit.quiet([36] + [37] * 15, cfg)
    # a loaded 256 r is settled at every shift, a slow average on its way is not
    assert unit.quiet([37] * 16, settings(fast_shift=0, slow_shift=7))
    unit = wr.WarnUnit()
    run(unit, cfg, 40, rate_of=lambda u: 0 if u < 2 else 37)
    assert unit.fast[0] >> 2 == 37 << 6 and unit.slow[0] < 256 * 37
    assert not unit.quiet([37] * 16, cfg)
    # a flag is never quiet
    unit = wr.WarnUnit()
    run(unit, settings(enable=1), 40, rate_of=lambda u: 0 if u < 2 else 37)
    assert unit.flag[0] == 1 and not unit.quiet([37] * 16, settings(enable=1))


def droop_model_log(replace=None):
    """Run the droop model on a hand-worked bench log, with one line replaced, and give its exit code and output."""
    zeros = "0" * 64
    lines = [
        "RST 1 0", "RST 10 1",
        "DRP 10 " + " ".join(f"{k}:48" for k in range(16)),
        f"IR 10 {zeros}", "PG 10 0000000000000000", f"THR 10 {zeros}",
        # enable in force from cycle 3, dwell 1 from 4, fast shift 0 and slow 7 from 5
        "WR 12 1000 00000001 f 1 0", "WR 13 e48 00000001 f 1 0", "WR 14 100c 00000070 f 1 0",
        # sample 10 (tick 20): cluster 0 at 60, F 15360 and S 120 in W2 from cycle 12
        "IR 20 FFFF" + "0" * 60,
        "RD 22 10c0 00000000 1 0", "RD 23 10c0 00783c00 1 0",
        # flag from cycle 13, levels from 14, the counter and the interrupt bit from 15
        "RD 23 1080 00000000 1 0", "RD 24 1080 00000001 1 0",
        "RD 24 e84 00000000 1 0", "RD 25 e84 00002222 1 0",
        "RD 25 1100 00000000 1 0", "RD 26 1100 00000001 1 0",
        "EVR 24 040 00000000 0", "EVR 25 040 00000800 0",
        "RD 26 1800 00000000 1 1", "WR 27 1080 ffffffff f 1 1", "RD 27 10bc 00000000 1 1",
        # seven cycles from the sample to the ports
        "THR 27 " + "2" * 64,
        # enable 0 in force from 21 drops the flag in 22, the ramp steps at 22 and 23
        "WR 30 1000 00000000 f 1 0",
        "THR 36 " + "1" * 64, "THR 37 " + zeros,
        # a counter clear with no strobe, a lock, and writes that the lock and the privilege refuse
        "WR 33 1100 00000000 0 1 0", "RD 35 1100 00000000 1 0",
        "WR 40 00c 00000001 1 1 0", "WR 42 1000 00000001 f 1 1", "WR 44 1100 00000000 f 1 0",
        "WR 46 1104 00000000 f 0 1", "RD 48 1000 00000000 0 0",
        "END 60",
    ]
    return selftest.replay_log("droop_model.py", lines, replace)


@check
def droop_model_warning_log():
    code, text = droop_model_log()
    assert code == 0, text
    assert "warning trips: 1 raised the level in force, 0 raised none" in text, text
    assert "1 warning raises checked at 7 cycles" in text, text
    assert "warning page 10 reads compared, 5 transfers refused" in text, text
    # the ports one cycle late fail the latency check
    code, text = droop_model_log(("THR 27 " + "2" * 64, "THR 28 " + "2" * 64))
    assert code == 1 and "LATENCY: warning of sample tick 20" in text, text
    # a flag shown one cycle early, a level one cycle late and a bit 11 read as clear
    for old, new, message in (("RD 23 1080 00000000 1 0", "RD 23 1080 00000001 1 0", "WARN_TRIPPED set up"),
                              ("RD 25 e84 00002222 1 0", "RD 25 e84 00000000 1 0", "DRP_GROUP_LEVEL set up"),
                              ("EVR 25 040 00000800 0", "EVR 25 040 00000000 0", "IRQ_STATUS expected"),
                              ("WR 42 1000 00000001 f 1 1", "WR 42 1000 00000001 f 1 0", "expected PSLVERR (locked)"),
                              ("RD 35 1100 00000000 1 0", "RD 35 1100 00000001 1 0", "WARN_COUNT(0) set up")):
        code, text = droop_model_log((old, new))
        assert code == 1 and message in text, (old, text)


if __name__ == "__main__":
    sys.exit(SUITE.main())
