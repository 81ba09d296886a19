#!/usr/bin/env python3
"""History bound of the sample buffer under earliest-deadline-first acquisition.

A burst on channel c (decimation R) asks for acquisition once its span is in
the buffer and is served by key deadline, Dkey = (512 - 2 * span) * 2R - 2
cycles after the request. The single unit is non-preemptive, each acquisition
takes at most COST cycles, and a channel asks again at least PERIOD * R cycles
later. Let b complete at f and let t1 be the last time before b started at
which the unit was idle or started a job with a later key than b's. From t1 to
f the unit runs at most one such job and otherwise only jobs released after t1
whose keys are not later than b's. With L = key(b) - t1, channel d has at most
max(0, floor((L - Dkey_d) / P_d) + 1) of them, so

    f - release(b) <= COST * (1 + sum_d jobs_d(L)) - (L - Dkey_c)

for some L >= Dkey_c. The script takes the largest right side over L and over
every mix of R that the load rule (ceil(2**24 / R), sum at most 2**24)
accepts, with a knapsack over how many jobs each other channel contributes.

Run: python3 dv/model/dmd_study_history.py (a few minutes, every R from 4 to 256)
"""

CHANNELS = 8
R_MIN, R_MAX = 4, 256
DEPTH = 512
GROUP = 4
LOAD_ONE = 1 << 24

UW = 64
W = 8
SPAN_LEAD = 2
SPAN_LAG = 2
SPAN = 4 * W + 2 * UW + SPAN_LEAD + SPAN_LAG + 1
COST = 384 + 48
PERIOD = 2 * (2 * 64 + 2 * UW - 2 * W)
REQUEST_DELAY = 2
START_DELAY = 4
TRACKER_JITTER = 8
TRACKER_LEAD = 12


def load(r):
    return -(-LOAD_ONE // r)


def key_deadline(r):
    return (DEPTH - 2 * SPAN) * 2 * r - 2


def jobs(r, window):
    if window < key_deadline(r):
        return 0
    return (window - key_deadline(r)) // (PERIOD * r) + 1


def step_points(limit):
    points = set()
    for r in range(R_MIN, R_MAX + 1):
        t = key_deadline(r)
        while t <= limit:
            points.add(t)
            t += PERIOD * r
    return sorted(points)


def most_jobs(window, budget, channels):
    """most jobs that channels with total load at most budget release in the window"""
    options = []
    level = 1
    while True:
        r = min((window + 2) // ((DEPTH - 2 * SPAN) * 2 + (level - 1) * PERIOD), R_MAX)
        if r < R_MIN:
            break
        options.append((level, load(r)))
        level += 1
    best = {0: 0}
    for _ in range(channels):
        grown = dict(best)
        for count, used in best.items():
            for extra, cost in options:
                total = used + cost
                if total <= budget and grown.get(count + extra, budget + 1) > total:
                    grown[count + extra] = total
        best = grown
    return max(best)


def response_bound(r, limit, points):
    """largest acquisition response time of a burst on a channel at R = r"""
    budget = LOAD_ONE - load(r)
    worst = 0
    for window in points:
        if window < key_deadline(r) or window > limit:
            continue
        total = jobs(r, window) + most_jobs(window, budget, CHANNELS - 1)
        worst = max(worst, COST * (1 + total) - (window - key_deadline(r)))
    return worst


def most_released(t):
    """most requests that a mix accepted by the load rule releases in t cycles from idle"""
    options = [(1, load(R_MAX))]
    level = 2
    while True:
        r = min(-(-t // (PERIOD * (level - 1))) - 1, R_MAX)
        if r < R_MIN:
            break
        options.append((level, load(r)))
        level += 1
    best = {0: 0}
    for _ in range(CHANNELS):
        grown = dict(best)
        for count, used in best.items():
            for extra, cost in options:
                total = used + cost
                if total <= LOAD_ONE and grown.get(count + extra, LOAD_ONE + 1) > total:
                    grown[count + extra] = total
        best = grown
    return max(best)


def busy_period():
    """longest time the unit can stay busy, which bounds every response"""
    steps = sorted({PERIOD * r * k for r in range(R_MIN, R_MAX + 1) for k in range(1, 60)})
    lower = 0
    for upper in steps:
        count = most_released(upper)
        needed = max(lower + 1, COST * count)
        if needed <= upper:
            return needed
        lower = upper
    raise SystemExit("no end of the busy period found")


def edf_limit(r, busy):
    """t1 and the completion lie in one busy period, so L <= busy + Dkey_c"""
    return busy + key_deadline(r)


def main():
    busy = busy_period()
    print(f"span {SPAN} samples, acquisition {COST} cycles, requests at least {PERIOD} R cycles apart, "
          f"acquisition load at most {COST / PERIOD:.3f}, longest busy period {busy} cycles")
    print("   R  response  held  allowance at start  steady allowance (cycles)")
    points = step_points(edf_limit(R_MAX, busy))
    largest = 0
    shown = (4, 5, 6, 7, 8, 10, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256)
    for r in range(R_MIN, R_MAX + 1):
        response = min(busy, response_bound(r, edf_limit(r, busy), points))
        waited = response + REQUEST_DELAY + START_DELAY
        held = SPAN + 2 * (GROUP - 1) + 1 + -(-waited // (2 * r)) + TRACKER_JITTER
        start_allowance = (DEPTH - held) * 2 * r
        steady = (DEPTH - TRACKER_LEAD - TRACKER_JITTER) * 2 * r
        largest = max(largest, held)
        if r in shown:
            print(f"{r:4d} {response:9d} {held:5d} {start_allowance:19d} {steady:17d}")
        assert held <= DEPTH, f"history exceeded at R = {r}"
    print(f"largest history {largest} of {DEPTH} samples")


if __name__ == "__main__":
    main()
