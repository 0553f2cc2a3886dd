"""DVFS sequencer rules, replayed from the ports of the bench log."""

import bisect

EPOCH = 1024
NPSTATE = 16

GAP = "Gap"
LOW = "Low"
IDLE = "Idle"
RISE = "Rise"
FALL = "Fall"
ERROR = "Error"
UNKNOWN = "Unknown"
BUSY_STATES = (GAP, LOW, RISE, FALL)

# Acknowledge seen by the sequencer two cycles after the port (Clock, reset and numbering)
SYNC_CYCLES = 2


class Levels:
    """A 0/1 level by cycle, from its change points."""

    def __init__(self, cycles, values):
        self.cycles = list(cycles)
        self.values = list(values)

    def at(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        return self.values[index] if index >= 0 else 0

    def first(self, start, value):
        """First cycle at or after start with the level at value, or None."""
        if self.at(start) == value:
            return start
        index = bisect.bisect_right(self.cycles, start)
        while index < len(self.cycles):
            if self.values[index] == value:
                return self.cycles[index]
            index += 1
        return None


def seen_ack(port):
    """Acknowledge level as the sequencer sees it, from the port timeline."""
    cycles = [c + SYNC_CYCLES for c in port.cycles[1:]]
    values = [v for v in port.values[1:]]
    return Levels(cycles, values)


def request_intervals(req):
    """(rise, fall, code) of every high stretch of a request timeline of (level, code)."""
    out = []
    rise = None
    code = None
    for cycle, (level, value) in zip(req.cycles[1:], req.values[1:]):
        if level == 1 and rise is None:
            rise = cycle
            code = value
        elif level == 0 and rise is not None:
            out.append((rise, cycle, code))
            rise = None
    if rise is not None:
        out.append((rise, None, code))
    return out


def phase_end(line, entry):
    """Last cycle of a Gap, Low, Rise or Fall entered in a cycle, when nothing else ends it.

    Every cycle compares the cycles spent in the phase, that one included,
    with max(value, 1) of the value in force in it, so a value written at or
    below the count already spent ends the phase in its first cycle in force.
    """
    index = bisect.bisect_right(line.cycles, entry) - 1
    cycle = entry
    while True:
        end = max(cycle, entry + max(line.values[index], 1) - 1)
        if index + 1 == len(line.cycles) or end < line.cycles[index + 1]:
            return end
        index += 1
        cycle = line.cycles[index]


class Engine:
    """Timed four-phase handshake engine of one port (Handshake engine).

    Starts are decisions of the sequencer, so a request that rises in Idle
    is taken from the log and checked separately against the start rules.
    Everything else is predicted: the fall of every request, retries after
    a first timeout, the gap, the error and the effect of a clear. The
    timeout and the gap are value tracks of the registers, each value in
    force from the cycle after the access phase of its write.
    """

    def __init__(self, name, ack, requests, clears, timeout, gap, end):
        self.name = name
        self.ack = ack
        self.requests = requests
        self.rises = [rise for rise, _, _ in requests]
        self.clears = clears
        self.timeout_line = timeout
        self.gap_line = gap
        self.end = end
        self.states = []
        self.state_cycles = []
        self.predicted = {}
        self.starts = []
        self.acks = []
        self.timeouts = []
        self.errors = []
        self.unexpected = []
        self.problems = []
        self.retries = 0
        self.run()

    def enter(self, cycle, state):
        self.states.append((cycle, state))
        self.state_cycles.append(cycle)

    def state_at(self, cycle):
        index = bisect.bisect_right(self.state_cycles, cycle) - 1
        return self.states[index][1] if index >= 0 else GAP

    def next_rise(self, after):
        index = bisect.bisect_left(self.rises, after)
        return self.requests[index] if index < len(self.requests) else None

    def timeout(self, cycle, count, held):
        """A timeout at the end of cycle: Gap with the retry held, or Error."""
        self.timeouts.append(cycle)
        if count >= 2:
            self.errors.append([cycle + 1, None])
            return ERROR, None
        return GAP, held

    def run(self):
        state = GAP
        cycle = 0
        count = 0
        held = None
        code = None
        kind = None
        while cycle <= self.end:
            self.enter(cycle, state)
            if state == GAP:
                cycle = phase_end(self.gap_line, cycle) + 1
                state = LOW
            elif state == LOW:
                last = phase_end(self.timeout_line, cycle)
                low = self.ack.first(cycle, 0)
                if low is not None and low <= last:
                    if held is not None:
                        state, code, kind = RISE, held, "retry"
                        self.retries += 1
                    else:
                        state, count = IDLE, 0
                    cycle = low + 1
                else:
                    count += 1
                    state, held = self.timeout(last, count, held)
                    cycle = last + 1
            elif state == IDLE:
                request = self.next_rise(cycle + 1)
                high = self.ack.first(cycle, 1)
                if request is None:
                    if high is not None and high <= self.end:
                        self.unexpected.append(high)
                    break
                rise = request[0]
                if high is not None and high < rise - 1:
                    # the start that follows is not visible, so follow the log to the next rise
                    self.unexpected.append(high)
                    self.enter(high, UNKNOWN)
                    kind = "resync"
                elif high == rise - 1:
                    self.problems.append(f"{self.name}: request rose in cycle {rise} after a "
                                         f"start in a cycle with the acknowledge seen high")
                    kind = "start"
                else:
                    kind = "start"
                    self.starts.append((rise - 1, request[2]))
                state, code, count, held = RISE, request[2], 0, None
                cycle = rise
            elif state == RISE:
                last = phase_end(self.timeout_line, cycle)
                high = self.ack.first(cycle, 1)
                if high is not None and high <= last:
                    self.predicted[cycle] = (high + 1, code, kind)
                    self.acks.append((high, code, kind))
                    state = FALL
                    cycle = high + 1
                else:
                    self.predicted[cycle] = (last + 1, code, kind)
                    count += 1
                    state, held = self.timeout(last, count, code)
                    cycle = last + 1
            elif state == FALL:
                last = phase_end(self.timeout_line, cycle)
                low = self.ack.first(cycle, 0)
                if low is not None and low <= last:
                    state, count, held = IDLE, 0, None
                    cycle = low + 1
                else:
                    count += 1
                    state, held = self.timeout(last, count, code)
                    cycle = last + 1
            elif state == ERROR:
                index = bisect.bisect_left(self.clears, cycle)
                if index >= len(self.clears):
                    break
                clear = self.clears[index]
                self.errors[-1][1] = clear + 1
                state, count, held = GAP, 0, None
                cycle = clear + 1
        self.compare_requests()

    def compare_requests(self):
        """Every request seen at the port must be one the engine predicts."""
        for rise, fall, code in self.requests:
            if rise > self.end:
                continue
            want = self.predicted.get(rise)
            if want is None:
                self.problems.append(f"{self.name}: request rose in cycle {rise} with the "
                                     f"engine in {self.state_at(rise - 1)}, where no request "
                                     f"may rise")
                continue
            want_fall, want_code, kind = want
            if fall is not None and fall != want_fall and want_fall <= self.end:
                self.problems.append(f"{self.name}: {kind} request of cycle {rise} fell in "
                                     f"cycle {fall}, expected {want_fall}")
            if code != want_code:
                self.problems.append(f"{self.name}: {kind} request of cycle {rise} has code "
                                     f"{code:#04x}, expected {want_code:#04x}")
        seen = {rise for rise, _, _ in self.requests}
        for rise, (_, _, kind) in self.predicted.items():
            if rise not in seen and rise <= self.end:
                self.problems.append(f"{self.name}: expected a {kind} request to rise in "
                                     f"cycle {rise}, none seen")

    def in_error(self, cycle):
        return any(start <= cycle and (stop is None or cycle < stop)
                   for start, stop in self.errors)

    def busy(self, cycle):
        state = self.state_at(cycle)
        if state == UNKNOWN:
            return None
        return state in BUSY_STATES


class Track:
    """Value by cycle, set from a cycle on (events must come in time order)."""

    def __init__(self, initial):
        self.cycles = [-1]
        self.values = [initial]

    def set(self, cycle, value):
        if cycle == self.cycles[-1]:
            self.values[-1] = value
        else:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]


def matches(table, code, field):
    """Every P-state whose code in field matches, lowest first."""
    return [q for q in range(NPSTATE) if table[q][field] == code]


class Domain:
    """Acknowledged index, safe bound and mode of one domain (Safe bounds, Domain modes).

    A start to q widens the bound from the next cycle, an acknowledge of q
    sets the index and the bound from the next cycle, and timeouts, errors
    and clears leave both alone. The mode is boot until the first
    acknowledge or error, fresh from an error until the next acknowledge.
    A regulator also keeps its pending code, 0xFF after reset and after an
    acknowledge, and at a start to q the lower of its ceiling and the
    frequency code of q. Errors and clears leave it alone.

    The port carries only the code, and the table may give several
    P-states the same code. A shared code of a start is resolved to the one
    P-state that the start rules allow: wanted(cycle, mode, held, bound)
    gives the P-states that the mode's rule names, and in normal mode the
    held index is left out because a start must change it. An acknowledge
    takes the P-state of the request it answers. A code that no rule
    decides is reported in problems and left out of the tracks.

    With a guard (a regulator under the guardband) every start carries the
    level that guard.start_level gives, its code is guard.code of its
    P-state at that level, and a normal-mode start may keep the held index
    when its level differs from the acknowledged one. The acknowledged level
    is kept in level and the level of every start in start_levels.

    The domain unpacks as (index, bound, mode).
    """

    def __init__(self, engine, table_at, field, reset_bound, widen, wanted, guard=None):
        self.field = field
        self.guard = guard
        self.level = Track(0)
        self.start_levels = {}
        self.index = Track(0)
        self.bound = Track(reset_bound)
        self.mode = Track("boot")
        self.pending = Track(0xFF)
        self.starts = {}
        self.acks = {}
        self.shared = 0
        self.problems = []
        self.run(engine, table_at, reset_bound, widen, wanted)

    def __iter__(self):
        return iter((self.index, self.bound, self.mode))

    def __getitem__(self, position):
        return (self.index, self.bound, self.mode)[position]

    def run(self, engine, table_at, current, widen, wanted):
        # order as they take effect, an unexpected acknowledge hides the start that follows
        events = [(start + 1, 0, start, code) for start, code in engine.starts]
        events += [(ack + 1, 1, ack, code) for ack, code, _ in engine.acks]
        events += [(start, 2, start, None) for start, _ in engine.errors]
        events += [(cycle, 3, cycle, None) for cycle, state in engine.states
                   if state == UNKNOWN]
        events.sort(key=lambda event: event[:3])
        held = 0
        held_level = 0
        move_level = 0
        mode = "boot"
        pending = None
        lowest = 0xFF
        guard = self.guard
        for effective, kind, at, code in events:
            if kind == 2:
                mode = "fresh"
                self.mode.set(effective, mode)
                continue
            if kind == 3:
                pending = None
                continue
            table = table_at(at)
            level = 0
            if guard is None:
                options = matches(table, code, self.field)
            elif kind == 0:
                level = guard.start_level(at, mode, move_level)
                options = [q for q in range(NPSTATE) if guard.code(table, q, level, at) == code]
                if not options:
                    self.problems.append(
                        f"{engine.name} start in cycle {at} ({mode} mode): code {code:#04x} is "
                        f"no P-state's code at level {level}, the level of this start")
            else:
                options = [q for q in range(NPSTATE)
                           if guard.code(table, q, move_level, at) == code]

            # start: the start rules pick one of the P-states that share the code
            if kind == 0:
                q = options[0] if len(options) == 1 else None
                if len(options) > 1:
                    self.shared += 1
                    allowed = set(wanted(at, mode, held, current))
                    if mode == "normal" and level == held_level:
                        allowed.discard(held)
                    hits = [p for p in options if p in allowed]
                    if len(hits) == 1:
                        q = hits[0]
                    else:
                        self.problems.append(
                            f"{engine.name} start in cycle {at} ({mode} mode): code "
                            f"{code:#04x} is shared by {_names(options)}, and the start "
                            f"rules allow {_names(sorted(allowed)) or 'none'}")
                self.starts[at] = q
                self.start_levels[at] = level
                move_level = level
                pending = q
                if q is not None:
                    if self.field == 0:
                        lowest = min(lowest, table[current][1], table[q][1])
                        self.pending.set(effective, lowest)
                    current = widen(current, self.value(table, q))
                    self.bound.set(effective, current)
                continue

            # acknowledge: the P-state of the request it answers
            answers = (guard.code(table, pending, move_level, at) if guard is not None
                       else table[pending][self.field]) if pending is not None else None
            if pending is not None and answers == code:
                q = pending
            elif len(options) == 1:
                q = options[0]
            else:
                q = None
                if options:
                    self.problems.append(
                        f"{engine.name} acknowledge in cycle {at}: code {code:#04x} is "
                        f"shared by {_names(options)} and answers no start that the "
                        f"rules decide")
            self.acks[at] = q
            if q is None:
                continue
            held = q
            held_level = move_level
            mode = "normal"
            current = self.value(table, q)
            lowest = 0xFF
            self.index.set(effective, q)
            self.level.set(effective, held_level)
            self.mode.set(effective, mode)
            self.bound.set(effective, current)
            self.pending.set(effective, lowest)

    def value(self, table, q):
        """Bound value of P-state q, its index for a regulator and its code for a PLL."""
        return q if self.field == 0 else table[q][1]


def _names(states):
    return ", ".join(f"P{q}" for q in states)


def target_choices(targets, cycle, valid_from, valid_to):
    """Allocator targets that may be in force in a cycle (Domain modes).

    targets maps an epoch to the allocator's targets of that epoch, and
    None stands for the boot P-state before the first run. From
    valid_from to valid_to both the old and the new targets are given, and
    bounds with valid_to below valid_from give exactly one.
    """
    epoch, offset = divmod(cycle, EPOCH)

    def of(e):
        while e >= 1 and e not in targets:
            e -= 1
        return targets[e] if e >= 1 else None

    if offset > valid_to:
        return [of(epoch)]
    if offset < valid_from:
        return [of(epoch - 1)]
    return [of(epoch - 1), of(epoch)]
