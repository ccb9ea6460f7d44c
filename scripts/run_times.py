#!/usr/bin/env python3
# ============================================================================
# run_times.py : measured run times, longest runs started first
# ============================================================================
# A times file holds one "name seconds" line per run. Runners start the runs
# they expect to take longest first, so that a long run never begins at the
# end of a pool and holds it up alone. Only the order depends on the file.

import os


def load(*paths):
    """Seconds by name; a later file overrides an earlier one."""
    times = {}
    for path in paths:
        if not path or not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    try:
                        times[words[0]] = float(words[1])
                    except ValueError:
                        pass
    return times


def save(path, measured):
    """Merges the new times into the file, keeping runs not made this time."""
    times = load(path)
    times.update(measured)
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    temporary = path + ".tmp"
    with open(temporary, "w") as handle:
        for name in sorted(times):
            handle.write(f"{name} {times[name]:.1f}\n")
    os.replace(temporary, path)


def estimates(items, name_of, times, fallback):
    """Expected seconds by name: known runs by their time, others by weight.

    An unknown run is given the longest known time scaled by its fallback
    weight over the largest weight, so a fresh tree keeps the order of the
    weights and a partly known one mixes the two.
    """
    items = list(items)
    largest_weight = max((fallback(item) for item in items), default=1) or 1
    longest = max(times.values(), default=1.0)
    expected = {}
    for item in items:
        name = name_of(item)
        known = times.get(name)
        expected[name] = known if known is not None else longest * fallback(item) / largest_weight
    return expected


def longest_first(items, name_of, times, fallback):
    expected = estimates(items, name_of, times, fallback)
    return sorted(items, key=lambda item: expected[name_of(item)], reverse=True)
