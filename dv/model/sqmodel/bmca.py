"""IEEE 1588-2019 dataset comparison (9.3.4, Figures 34 and 35) and state decision (9.3.3)."""

from dataclasses import dataclass

A_BETTER, A_TOPOLOGY, B_BETTER, B_TOPOLOGY, ERROR1, ERROR2 = range(6)
RESULT_NAMES = ["A_BETTER", "A_TOPOLOGY", "B_BETTER", "B_TOPOLOGY", "ERROR1", "ERROR2"]


@dataclass
class Dataset:
    priority1: int
    clock_class: int
    clock_accuracy: int
    variance: int
    priority2: int
    gm_identity: int
    steps_removed: int
    sender: int  # sourcePortIdentity, clockIdentity << 16 | portNumber
    receiver: int  # portIdentity of the port that received it

    def attributes(self):
        return (self.priority1, self.clock_class, self.clock_accuracy, self.variance, self.priority2)


def compare(a, b):
    """Return the relation of A to B as one of the six results."""
    if a.gm_identity != b.gm_identity:
        key_a = a.attributes() + (a.gm_identity,)
        key_b = b.attributes() + (b.gm_identity,)
        return A_BETTER if key_a < key_b else B_BETTER
    # same grandmaster: topology
    if a.steps_removed > b.steps_removed + 1:
        return B_BETTER
    if a.steps_removed + 1 < b.steps_removed:
        return A_BETTER
    if a.steps_removed > b.steps_removed:
        if a.receiver < a.sender:
            return B_BETTER
        if a.receiver > a.sender:
            return B_TOPOLOGY
        return ERROR1
    if a.steps_removed < b.steps_removed:
        if b.receiver < b.sender:
            return A_BETTER
        if b.receiver > b.sender:
            return A_TOPOLOGY
        return ERROR1
    if a.sender < b.sender:
        return A_TOPOLOGY
    if a.sender > b.sender:
        return B_TOPOLOGY
    a_port = a.receiver & 0xFFFF
    b_port = b.receiver & 0xFFFF
    if a_port < b_port:
        return A_TOPOLOGY
    if a_port > b_port:
        return B_TOPOLOGY
    return ERROR2


def a_wins(result):
    return result not in (B_BETTER, B_TOPOLOGY)


def best(datasets):
    """Best of a list (None entries ignored); the earlier one stays on a tie."""
    winner = None
    for candidate in datasets:
        if candidate is None:
            continue
        if winner is None or not a_wins(compare(winner, candidate)):
            winner = candidate
    return winner


def own_dataset(clock_identity, priority1, clock_class, clock_accuracy, variance, priority2):
    identity = clock_identity << 16
    return Dataset(priority1, clock_class, clock_accuracy, variance, priority2,
                   clock_identity, 0, identity, identity)


def state_decision(d0, erbest, master_only=None):
    """Recommended state per port: ('M1'|'M2'|'M3'|'P1'|'P2'|'S1'), Ebest port."""
    ports = len(erbest)
    master_only = master_only or [False] * ports
    candidates = [None if master_only[p] else erbest[p] for p in range(ports)]
    ebest = best(candidates)
    ebest_port = candidates.index(ebest) if ebest is not None else None
    decisions = []
    for p in range(ports):
        if master_only[p]:
            decisions.append("M2")
        elif d0.clock_class <= 127:
            if candidates[p] is None or a_wins(compare(d0, candidates[p])):
                decisions.append("M1")
            else:
                decisions.append("P1")
        elif ebest is None or a_wins(compare(d0, ebest)):
            decisions.append("M2")
        elif ebest_port == p:
            decisions.append("S1")
        elif candidates[p] is not None and compare(ebest, candidates[p]) == A_TOPOLOGY:
            decisions.append("P2")
        else:
            decisions.append("M3")
    return decisions, ebest, ebest_port


def eligible_state_decision(d0, erbest, eligible, master_only=None):
    """State decision with ESMC eligibility (the ESMC description, Eligibility).

    The foreign masters of an ineligible port stay out of Ebest. Each port
    decides on the best of the eligible ports and itself, so an ineligible
    port decides as if it were eligible and takes PASSIVE ("PE") where that
    gives S1. Returns the decisions and Ebest of the eligible ports with its
    port, which is where the datasets come from when some port decided S1.
    """
    ports = len(erbest)
    decisions = []
    for p in range(ports):
        members = [erbest[q] if eligible[q] or q == p else None for q in range(ports)]
        decision = state_decision(d0, members, master_only)[0][p]
        decisions.append("PE" if decision == "S1" and not eligible[p] else decision)
    _, ebest, ebest_port = state_decision(d0, [erbest[q] if eligible[q] else None for q in range(ports)],
                                          master_only)
    return decisions, ebest, ebest_port


def transparent_state_decision(erbest, eligible=None):
    """State decision of the transparent clock (Transparent clock, Roles in transparent mode).

    Every port decides as a slave-only port and our own dataset takes no
    part, so any foreign master can win. Ebest is taken over the eligible
    ports. Each port decides on the best of the eligible ports and itself:
    it tracks ("S1") when that best is its own Erbest and it is eligible,
    takes "PASSIVE" when it hears a qualified master otherwise, and
    "LISTENING" when it hears none. Returns the decisions and Ebest with
    its port.
    """
    ports = len(erbest)
    eligible = eligible or [True] * ports
    decisions = []
    for p in range(ports):
        members = [erbest[q] if eligible[q] or q == p else None for q in range(ports)]
        top = best(members)
        if top is not None and members.index(top) == p and eligible[p]:
            decisions.append("S1")
        elif erbest[p] is not None:
            decisions.append("PASSIVE")
        else:
            decisions.append("LISTENING")
    candidates = [erbest[q] if eligible[q] else None for q in range(ports)]
    ebest = best(candidates)
    ebest_port = candidates.index(ebest) if ebest is not None else None
    return decisions, ebest, ebest_port
