"""Guardband levels of the DVFS sequencer, replayed from the regulator ports."""

import bisect

import lat_ref as ref
from ep_log import Timeline

EPOCH = ref.EPOCH_CYCLES
LEVELS = ref.GB_LEVELS
CODE_MAX = 255

# The allocator's valid in epoch cycle 645 loads the level targets with the P-state
# targets, and both are used from the next cycle
LEVEL_LOAD_CYCLE = 646


def gb_code(table, q, level, step):
    """Regulator code of P-state q at a guardband level."""
    return min(CODE_MAX, table[q][0] + level * step)


def cluster_levels(word):
    """The 16 cluster levels packed in a GB_LEVELS word."""
    return [(word >> (2 * k)) & 3 for k in range(ref.NCLUSTER)]


def domain_levels(variant, levels):
    """Voltage-domain levels from the cluster levels: the largest of a rail's four clusters,
    and a core's own cluster in the ivr build."""
    _, nv, _ = ref.build_sizes(variant)
    if nv == ref.NRAIL:
        return [max(levels[4 * d:4 * d + 4]) for d in range(nv)]
    return [levels[d // 4] for d in range(nv)]


def pairs_of(table, code, step):
    """Every (index, level) pair whose request code is code."""
    return [(q, level) for level in range(LEVELS) for q in range(ref.NPSTATE)
            if gb_code(table, q, level, step) == code]


class LevelTargets:
    """Level target of every voltage domain by cycle.

    decided maps an epoch n to the domain levels decided at its boundary.
    They are the targets from epoch cycle 646 of epoch n to epoch cycle 645
    of epoch n + 1, and 0 before the first load after reset.
    """

    def __init__(self, decided):
        self.decided = dict(decided)

    def epoch_of(self, cycle):
        epoch, offset = divmod(cycle, EPOCH)
        return epoch if offset >= LEVEL_LOAD_CYCLE else epoch - 1

    def loaded(self, cycle):
        """Domain levels in force in a cycle, or None before the first load."""
        epoch = self.epoch_of(cycle)
        while epoch >= 1 and epoch not in self.decided:
            epoch -= 1
        return self.decided.get(epoch) if epoch >= 1 else None

    def at(self, domain, cycle):
        levels = self.loaded(cycle)
        return 0 if levels is None else levels[domain]


class Guard:
    """Level rules of the regulator moves of one voltage domain, for dvfs_ref.Domain.

    A new move carries the level target in force in its start cycle, and the
    Fresh start after an error clear the level of the move that ended in the
    error. Its code is min(255, vf[q].vcode + level * GB_STEP).
    """

    def __init__(self, domain, targets, step_at):
        self.domain = domain
        self.targets = targets
        self.step_at = step_at

    def start_level(self, cycle, mode, error_level):
        if mode == "fresh" and error_level is not None:
            return error_level
        return self.targets.at(self.domain, cycle)

    def code(self, table, q, level, cycle):
        return gb_code(table, q, level, self.step_at(cycle))


def pair_timeline(log, domain, table_at, step_at, targets, index_hint=None):
    """Acknowledged (index, level) pair and code of a regulator, by cycle.

    An acknowledge that rises at the port in cycle p while the request is
    high completes the handshake, and the pair is in force from p + 3. The
    pair of a code is the one at the level target in force when its request
    rose, else the level of the move before it (a retry or the recovery
    after an error), else the one pair that gives the code. Where several
    P-states give the code at that level, as saturated codes do, the index
    that index_hint(domain, cycle) names first wins. Returns the index,
    level and code timelines and a list of codes left unresolved.
    """
    index = Timeline(0)
    level = Timeline(0)
    code = Timeline(None)
    unresolved = []
    previous = 0
    for cycle, vcode in log.completed_acks(domain):
        # the code holds while requested, so the entry in force began at the rise
        requests = log.vreq[domain]
        rise = requests.cycles[bisect.bisect_right(requests.cycles, cycle) - 1]
        table = table_at(cycle)
        pairs = pairs_of(table, vcode, step_at(cycle))
        chosen = None
        hints = index_hint(domain, rise - 1) if index_hint else []
        for want in (targets.at(domain, rise - 1), previous):
            hits = [p for p in pairs if p[1] == want]
            named = [p for hint in hints for p in hits if p[0] == hint]
            if len(hits) == 1 or (hits and named):
                chosen = hits[0] if len(hits) == 1 else named[0]
                break
        if chosen is None and len(pairs) == 1:
            chosen = pairs[0]
        if chosen is None:
            unresolved.append((cycle, vcode, pairs))
            continue
        previous = chosen[1]
        index.set(cycle + 3, chosen[0])
        level.set(cycle + 3, chosen[1])
        code.set(cycle + 3, vcode)
    return index, level, code, unresolved
