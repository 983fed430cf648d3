#!/usr/bin/env python3
"""Expected read rate of the slow domain (domain 3) of stress_long_s2 from its quotas and table latency."""

import heapq
import random
import sys

LATENCY = (300, 2000)
LINES = 512
TAGS = 256
ROW_IDS = 4
SLOT_SPAN = 0x0400_0000
CYCLES = 2_000_000

# Domain 3 as the test prints it, per seed. A slot is (rows, stride, row bytes,
# cacheable). The other reservations are summed over domains 0 to 2 and 4 to 7.
CONFIGS = {
    1: {
        "line_rsv": 27, "line_max": 277, "tag_rsv": 25, "tag_max": 160,
        "other_line_rsv": 55 + 40 + 32 + 58 + 43 + 27 + 30,
        "other_tag_rsv": 23 + 21 + 21 + 20 + 25 + 3 + 8,
        "slots": [(108, 1856, 4 * 464, True), (131, 832, 2 * 376, False),
                  (123, 864, 2 * 432, False), (101, 52, 8 + 8, False)],
    },
    15: {
        "line_rsv": 23, "line_max": 170, "tag_rsv": 25, "tag_max": 102,
        "other_line_rsv": 40 + 5 + 15 + 38 + 57 + 3 + 48,
        "other_tag_rsv": 21 + 21 + 4 + 25 + 5 + 10 + 1,
        "slots": [(155, 2084, 4 * 512, True), (49, 1008, 2 * 504, True),
                  (34, 256, 2 * 128, True), (43, 104, 24 + 8, False)],
    },
}


def row_shape(slots, slot, index):
    """Lines of one row and the beats of each of its reads. A cacheable row
    reads every line on a tag of its own, and a plain row splits at 4 KB."""
    _, stride, row_bytes, cacheable = slots[slot]
    addr = slot * SLOT_SPAN + index * stride
    first = addr // 64
    last = (addr + row_bytes - 1) // 64
    lines = last - first + 1
    if cacheable:
        return lines, [1] * lines
    page_end = (first // 64 + 1) * 64
    if last >= page_end:
        return lines, [page_end - first, last - page_end + 1]
    return lines, [lines]


def items(rng, slots):
    """Row stream of random jobs as the test builds them: one to six bags of
    zero to twelve rows, 2% of indices out of bounds, a marker line for an
    empty bag, a zero row and the end of the job."""
    while True:
        slot = rng.randrange(len(slots))
        for _ in range(rng.randint(1, 6)):
            length = rng.randrange(2) if rng.randrange(5) == 0 else rng.randint(0, 12)
            if length == 0:
                yield 1, []
            for _ in range(length):
                if rng.randrange(100) < 2:
                    yield 1, []
                else:
                    yield row_shape(slots, slot, rng.randrange(slots[slot][0]))
        yield 1, []


def simulate(slots, line_cap, tag_cap, cycles=CYCLES, seed=1):
    """One domain that always has work and may always draw on the pool. A
    grant takes the item's lines and tags, one line is allocated a cycle, and
    every read waits for the reads before it on its ID. A tag comes back with
    the read's last beat and a line when its row is released, in grant order
    and one line a cycle."""
    rng = random.Random(seed)
    stream = items(rng, slots)
    pending = next(stream)
    events = []
    rows = []  # reads outstanding and lines of every granted item
    head = 0
    id_done = [0] * ROW_IDS
    rotation = 0
    lines_used = tags_used = 0
    next_grant = next_pick = 0
    beats = lines_granted = tags_granted = 0
    line_sum = tag_sum = 0
    line_short = tag_short = 0

    for now in range(cycles):
        # Last beats
        while events and events[0][0] <= now:
            _, row = heapq.heappop(events)
            tags_used -= 1
            rows[row][0] -= 1

        # In-order release
        if now >= next_pick and head < len(rows) and rows[head][0] == 0:
            lines_used -= rows[head][1]
            next_pick = now + max(2, rows[head][1])
            head += 1

        # Grant and reads
        lines, reads = pending
        if now >= next_grant:
            if lines_used + lines > line_cap:
                line_short += 1
            elif tags_used + len(reads) > tag_cap:
                tag_short += 1
            else:
                rows.append([len(reads), lines])
                lines_used += lines
                tags_used += len(reads)
                lines_granted += lines
                tags_granted += len(reads)
                issue = now + lines + 2
                for count in reads:
                    ready = issue + rng.randint(*LATENCY)
                    done = max(ready, id_done[rotation]) + count
                    id_done[rotation] = done
                    rotation = (rotation + 1) % ROW_IDS
                    heapq.heappush(events, (done + 2, len(rows) - 1))
                    beats += count
                    issue += 1
                next_grant = now + max(2, lines)
                pending = next(stream)

        line_sum += lines_used
        tag_sum += tags_used

    return {
        "rate": beats / cycles,
        "lines": line_sum / cycles,
        "tags": tag_sum / cycles,
        "line_hold": line_sum / lines_granted,
        "tag_hold": tag_sum / tags_granted,
        "line_short": line_short / cycles,
        "tag_short": tag_short / cycles,
    }


def report(seed):
    config = CONFIGS[seed]
    mean_latency = sum(LATENCY) / 2
    line_cap = min(config["line_max"], LINES - config["other_line_rsv"])
    tag_cap = min(config["tag_max"], TAGS - config["other_tag_rsv"])
    print(f"seed {seed}: line cap {line_cap} (maximum {config['line_max']}), "
          f"tag cap {tag_cap} (maximum {config['tag_max']})")
    print(f"  line maximum over the mean latency {config['line_max'] / mean_latency:.3f} lines a cycle, "
          f"line cap over it {line_cap / mean_latency:.3f}")
    for name, lines, tags in (("caps", line_cap, tag_cap), ("maximums", config["line_max"], config["tag_max"])):
        result = simulate(config["slots"], lines, tags)
        print(f"  at the {name}: {result['rate']:.4f} beats a cycle, {result['lines']:.1f} lines and "
              f"{result['tags']:.1f} tags held, line hold {result['line_hold']:.0f} and tag hold "
              f"{result['tag_hold']:.0f} cycles, short of lines {result['line_short']:.0%} and of tags "
              f"{result['tag_short']:.0%} of cycles")


def main():
    seeds = [int(arg) for arg in sys.argv[1:]] or sorted(CONFIGS)
    for seed in seeds:
        report(seed)


if __name__ == "__main__":
    main()
