"""Reset schedules and scoreboards (Common library, Synchronizers and Dual-clock FIFO)."""

import bisect

from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time


def now():
    """Simulation time in ns, the unit of every time here."""
    return get_sim_time(unit="ps") / 1000.0


class EdgeLog:
    """Rising edges of one clock with the value of a reset at each, and
    optionally of an active flag as it stands before the edge."""

    def __init__(self):
        self.times = []
        self.reset = []
        self.active = []

    def add(self, time, reset, active=None):
        self.times.append(time)
        self.reset.append(reset)
        self.active.append(active)

    def windows(self):
        """(first edge sampling the reset high, first edge sampling it low)."""
        out = []
        start = None
        for t, r in zip(self.times, self.reset):
            if r and start is None:
                start = t
            elif not r and start is not None:
                out.append((start, t))
                start = None
        if start is not None:
            out.append((start, float("inf")))
        return out

    def after(self, time, count):
        """The next `count` edges after `time`, as (time, reset) pairs."""
        i = bisect.bisect_right(self.times, time)
        return list(zip(self.times[i:i + count], self.reset[i:i + count]))

    def between(self, start, end):
        """Number of edges in (start, end]."""
        return bisect.bisect_right(self.times, end) - bisect.bisect_right(self.times, start)


async def log_samples(clock, signal, log, stop):
    """Record the value of a signal driven from another clock at each rising
    edge of clock. The two clocks never have coincident edges."""
    while not stop["done"]:
        await RisingEdge(clock)
        log.add(now(), int(signal.value))


async def log_edges(clock, reset, period, log, stop, active=None):
    """Record each rising edge of clock with the reset value it samples."""
    # We sample at the falling edge before the rising one, where the inputs the design
    # takes at that edge are already stable.
    while not stop["done"]:
        await FallingEdge(clock)
        log.add(now() + period / 2, int(reset.value),
                None if active is None else int(active.value))


def reset_plan(rng, scenarios, period_a, period_b, flush_side=None):
    """A random schedule of resets of sides a and b.

    Returns a list of (side, start ns, cycles) and the names of the
    scenarios in order. Each scenario is one of: a alone, b alone, a then b
    overlapping, b then a overlapping, both at once, one nested in the
    other, and, with flush_side, a reset of either side in the flush that a
    first reset started. Scenarios are separated by random quiet gaps, some
    of them short enough that a reset lands in the previous flush.
    """
    plan = []
    names = []
    time = 400.0
    kinds = ["a", "b", "a_then_b", "b_then_a", "together", "a_in_b", "b_in_a"]
    if flush_side:
        kinds += ["flush_a", "flush_b"]
    for i in range(scenarios):
        kind = kinds[i % len(kinds)] if i < len(kinds) else rng.choice(kinds)
        names.append(kind)
        la, lb = rng.randint(1, 12), rng.randint(1, 12)
        if kind == "a":
            plan.append(("a", time, la))
        elif kind == "b":
            plan.append(("b", time, lb))
        elif kind == "a_then_b":
            plan.append(("a", time, la + 4))
            plan.append(("b", time + rng.uniform(1, la + 3) * period_a, lb))
        elif kind == "b_then_a":
            plan.append(("b", time, lb + 4))
            plan.append(("a", time + rng.uniform(1, lb + 3) * period_b, la))
        elif kind == "together":
            plan.append(("a", time, la))
            plan.append(("b", time, lb))
        elif kind == "a_in_b":
            plan.append(("b", time, 16))
            plan.append(("a", time + rng.uniform(1, 8) * period_b, rng.randint(1, 6)))
        elif kind == "b_in_a":
            plan.append(("a", time, 16))
            plan.append(("b", time + rng.uniform(1, 8) * period_a, rng.randint(1, 6)))
        elif kind in ("flush_a", "flush_b"):
            # a first reset of one side, then a second reset of either side
            # a few cycles after it ends, while the flush is still running
            first = kind[-1]
            length = la if first == "a" else lb
            period = period_a if first == "a" else period_b
            plan.append((first, time, length))
            second = rng.choice(["a", "b"])
            plan.append((second, time + (length + rng.uniform(0, 10)) * period, rng.randint(1, 4)))
        end = max(start + cycles * (period_a if side == "a" else period_b)
                  for side, start, cycles in plan)
        gap = rng.choice([rng.uniform(0, 12), rng.uniform(20, 80), rng.uniform(80, 300)])
        time = end + gap * max(period_a, period_b)
    return plan, names


async def drive_resets(clock, reset, plan, side, windows):
    """Apply the resets of one side from the plan, each from the first edge
    of its clock after its start time. Overlapping entries of the same side
    merge. Records (start edge, end edge) windows of the design's view."""
    entries = sorted((start, cycles) for s, start, cycles in plan if s == side)
    asserted_at = None
    remaining = 0
    index = 0
    while index < len(entries) or remaining > 0:
        await RisingEdge(clock)
        t = now()
        while index < len(entries) and entries[index][0] <= t:
            remaining = max(remaining, entries[index][1])
            index += 1
        if remaining > 0:
            if asserted_at is None:
                reset.value = 1
                asserted_at = t
            remaining -= 1
        elif asserted_at is not None:
            reset.value = 0
            windows.append((asserted_at, t))
            asserted_at = None
    await RisingEdge(clock)
    reset.value = 0
    if asserted_at is not None:
        windows.append((asserted_at, now()))


def answer_edge(t_take, dst_edges, src_seen):
    """The destination edge that answers a word taken at t_take, and whether
    the destination was in reset there, or None if the log ends first."""
    source_at = {round(t, 2): r for t, r in zip(src_seen.times, src_seen.reset)}
    i = bisect.bisect_right(dst_edges.times, t_take) + 2
    while i < len(dst_edges.times):
        in_reset = dst_edges.reset[i]
        seen = source_at.get(round(dst_edges.times[i - 2], 2))
        if seen is None:
            return None
        if not in_reset or seen:
            return dst_edges.times[i], bool(in_reset)
        i += 1
    return None


def check_toggle_crossing(name, sent, delivered, dst_edges, src_seen=None):
    """Scoreboard of the pulse rule, or with src_seen (the source reset at
    every destination edge) of the handshake rule.

    A pulse sent at source edge s shows in the cycle that starts at the third
    destination edge after s, exactly once, unless the destination reset was
    high at one of those three edges. A handshake word taken at s is answered
    at the first destination edge from the third one after s at which the
    destination is out of reset or sees the source in reset (as sampled two
    destination edges earlier). Out of reset it shows once in the cycle that
    edge starts, in reset it is discarded.

    sent: [(take edge time, item)], delivered: [(valid edge time, item)],
    where the valid edge is the destination edge that starts the cycle in
    which the item shows. Returns counts of delivered and discarded items.
    """
    errors = []
    by_item = {}
    for t, item in delivered:
        by_item.setdefault(item, []).append(t)
    discarded = 0
    last_index = -1
    order = {item: i for i, (_, item) in enumerate(sent)}
    for t, item in delivered:
        if item not in order:
            errors.append(f"{name}: {item} delivered at {t:.1f} but never taken")
            continue
        if order[item] <= last_index:
            errors.append(f"{name}: {item} delivered at {t:.1f} out of order or twice")
        last_index = max(last_index, order[item])
    for t_take, item in sent:
        times = by_item.get(item, [])
        if len(times) > 1:
            errors.append(f"{name}: {item} delivered {len(times)} times")
        if src_seen is not None:
            answer = answer_edge(t_take, dst_edges, src_seen)
            if answer is None:
                continue  # still in flight at the end
            due, in_reset = answer
            if in_reset:
                if times:
                    errors.append(f"{name}: {item} taken at {t_take:.1f} delivered although "
                                  f"discarded by both resets at {due:.1f}")
                discarded += 1
                continue
        else:
            edges = dst_edges.after(t_take, 3)
            if len(edges) < 3:
                continue  # still in flight at the end
            due = edges[2][0]
            if not times:
                if not any(r for _, r in edges):
                    errors.append(f"{name}: {item} taken at {t_take:.1f} lost without a "
                                  f"destination reset")
                discarded += 1
                continue
        if not times:
            errors.append(f"{name}: {item} taken at {t_take:.1f} lost, due at {due:.1f}")
            continue
        if abs(times[0] - due) > 0.01:
            errors.append(f"{name}: {item} taken at {t_take:.1f} shows at {times[0]:.1f}, "
                          f"expected at {due:.1f}")
    assert not errors, "\n".join(errors[:10])
    return len(delivered), discarded


def check_async_fifo(writes, reads, wr_edges, rd_edges, period_wr, period_rd, drained):
    """Scoreboard of the async FIFO rule.

    Words are read in order and at most once. A reset of either side empties both: a
    word written before the reset, or up to four cycles after it before the writer can
    know, is never read after the flush. A word that is not read was lost to such a
    reset, and every other word is read. Both sides are inactive from four cycles after
    either reset starts until both are out of reset, and active again within 40 cycles.

    writes and reads are [(edge time, word)] with unique increasing words.
    drained is the time after which no reset came and the reader emptied
    the FIFO. Returns (read, flushed) counts.
    """
    errors = []
    wr_resets = wr_edges.windows()
    rd_resets = rd_edges.windows()
    written_at = dict((word, t) for t, word in writes)
    # a writer can push for four of its cycles after a read reset starts,
    # before it knows, and a reader can pop for four of its cycles after a
    # write reset starts
    unaware_wr = 4.5 * period_wr
    unaware_rd = 4.5 * period_rd

    last = None
    for t_read, word in reads:
        if word not in written_at:
            errors.append(f"async FIFO: word {word} read at {t_read:.1f} was never written")
            continue
        if last is not None and word <= last:
            errors.append(f"async FIFO: word {word} read at {t_read:.1f} out of order or twice")
        last = word
        t_write = written_at[word]
        for start, _end in rd_resets:
            if start < t_read and t_write < start + unaware_wr:
                errors.append(f"async FIFO: word {word} written at {t_write:.1f} read at "
                              f"{t_read:.1f} after the read reset at {start:.1f}")
        for start, _end in wr_resets:
            if t_write < start and t_read > start + unaware_rd:
                errors.append(f"async FIFO: word {word} written at {t_write:.1f} read at "
                              f"{t_read:.1f} after the write reset at {start:.1f}")
    read_words = set(word for _, word in reads)
    flushed = 0
    for t_write, word in writes:
        if word in read_words:
            continue
        flushed += 1
        if t_write > drained:
            errors.append(f"async FIFO: word {word} written at {t_write:.1f} never read")
            continue
        if not any(start > t_write - unaware_wr for start, _ in rd_resets + wr_resets):
            errors.append(f"async FIFO: word {word} written at {t_write:.1f} lost without a reset")

    # Both sides inactive from four of their own cycles after either reset
    # starts until it ends, and active again within 40 cycles of the end of
    # the last reset, unless another starts first.
    sides = ((wr_edges, period_wr), (rd_edges, period_rd))
    for log, period in sides:
        for other_resets in (wr_resets, rd_resets):
            for start, end in other_resets:
                for t, active in zip(log.times, log.active):
                    if start + 4.5 * period <= t <= end and active:
                        errors.append(f"async FIFO: side active at {t:.1f} in the reset "
                                      f"from {start:.1f} to {end:.1f}")
                        break
    all_resets = sorted(wr_resets + rd_resets)
    for log, period in sides:
        for _start, end in all_resets:
            if end == float("inf"):
                continue
            deadline = end + 40 * max(period_wr, period_rd)
            if any(end < s < deadline for s, _ in all_resets) or deadline > log.times[-1]:
                continue
            if not any(a for t, a in zip(log.times, log.active) if end < t <= deadline):
                errors.append(f"async FIFO: side not active within 40 cycles of the reset "
                              f"ending at {end:.1f}")
    assert not errors, "\n".join(errors[:10])
    return len(reads), flushed
