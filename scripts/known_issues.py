#!/usr/bin/env python3
# ============================================================================
# known_issues.py : read the known-issue list and judge a listed miss
# ============================================================================
# A line of dv/known_issues.txt is "name figure reason". The figure is the
# result the listed check gives now, and a miss is waived only down to it:
#   P/N       at least P of N trials pass (a set of exactly N trials)
#   R.RRx     a BER ratio to clean of at most R.RR
#   L.LLdB    an implementation loss of at most L.LL dB
#   lost<=K   at most K losses of lock, the run otherwise as its target asks
#   -         no figure: a simulation row that passes or fails as a whole,
#             or a note that no script compares
# A listed check that meets its target, or gives a better figure than its
# line, is printed with a note so that the line is taken out or updated.

import re
import sys

FIGURE = re.compile(r"^(?:(?P<passes>\d+)/(?P<trials>\d+)|(?P<ratio>\d+(?:\.\d+)?)x|"
                    r"(?P<loss>-?\d+(?:\.\d+)?)dB|lost<=(?P<lost>\d+)|-)$")


def parse_figure(text):
    """Returns (kind, value) of a figure; kind is None for '-'."""
    match = FIGURE.match(text)
    if not match:
        raise ValueError(f"figure not understood: {text}")
    if match.group("passes") is not None:
        return "passes", (int(match.group("passes")), int(match.group("trials")))
    for kind in ("ratio", "loss"):
        if match.group(kind) is not None:
            return kind, float(match.group(kind))
    if match.group("lost") is not None:
        return "lost", int(match.group("lost"))
    return None, None


def read(path="dv/known_issues.txt"):
    """Returns {name: (figure, reason)} of the list."""
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: name, figure and reason expected")
            name, figure, reason = fields
            try:
                parse_figure(figure)
            except ValueError as error:
                sys.exit(f"{path}:{number}: {error}")
            known[name] = (figure, reason)
    return known


def within(figure, kind, value):
    """True when a measured value of the given kind is no worse than the figure."""
    want_kind, want = parse_figure(figure)
    if want_kind != kind or value is None:
        return False
    if kind == "passes":
        return value[1] == want[1] and value[0] >= want[0]
    if kind in ("ratio", "loss"):
        return round(value, 2) <= want
    return value <= want


def better(figure, kind, value):
    """True when a waived value is better than the figure of its line."""
    want_kind, want = parse_figure(figure)
    if kind == "passes":
        return value[0] > want[0]
    if kind in ("ratio", "loss"):
        return round(value, 2) < want
    return value < want


def note_passes(name):
    return f"note: {name}: listed set passes; take it out of the known-issue list"


def verdict(known, name, met, kind=None, value=None):
    """Judges one listed or unlisted check.

    Returns (state, suffix, note): state is "pass", "known" or "fail", the
    suffix is added to the printed verdict, and the note (or None) is printed
    at the end of the run."""
    if name not in known:
        return ("pass" if met else "fail"), "", None
    if met:
        return "pass", "", note_passes(name)
    figure = known[name][0]
    if kind is not None and within(figure, kind, value):
        note = None
        if better(figure, kind, value):
            note = f"note: {name}: better than its listed figure {figure}; update the line"
        return "known", f" (known issue, listed at {figure})", note
    return "fail", f" (listed at {figure}, worse or not comparable)", None


def self_test():
    known = {"a": ("38/40", ""), "b": ("2.16x", ""), "c": ("0.45dB", ""), "d": ("lost<=3", ""),
             "e": ("-", "")}
    cases = [
        (("a", False, "passes", (38, 40)), "known"),
        (("a", False, "passes", (37, 40)), "fail"),
        (("a", False, "passes", (3, 4)), "fail"),        # not the listed set size
        (("a", False, "passes", (0, 40)), "fail"),
        (("a", True, "passes", (40, 40)), "pass"),
        (("b", False, "ratio", 2.16), "known"),
        (("b", False, "ratio", 2.164), "known"),
        (("b", False, "ratio", 2.17), "fail"),
        (("b", False, "lost", 1), "fail"),               # lock lost: another kind of miss
        (("b", False, "ratio", None), "fail"),
        (("c", False, "loss", 0.45), "known"),
        (("c", False, "loss", 0.46), "fail"),
        (("d", False, "lost", 3), "known"),
        (("d", False, "lost", 4), "fail"),
        (("e", False, None, None), "fail"),
        (("f", False, "lost", 0), "fail"),
        (("f", True, None, None), "pass"),
    ]
    bad = 0
    for (name, met, kind, value), want in cases:
        got = verdict(known, name, met, kind, value)[0]
        if got != want:
            print(f"self-test: {name} {met} {kind} {value}: {got}, {want} wanted")
            bad += 1
    assert verdict(known, "a", True)[2] and verdict(known, "a", False, "passes", (39, 40))[2]
    for text in ("38/40", "2.16x", "0.45dB", "lost<=0", "-"):
        parse_figure(text)
    for text in ("38 of 40", "2.16", "x", "lost<3"):
        try:
            parse_figure(text)
            print(f"self-test: figure {text} accepted")
            bad += 1
        except ValueError:
            pass
    print(f"known-issue judging: {len(cases) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    if len(sys.argv) > 1 and sys.argv[1] == "--self-test":
        sys.exit(self_test())
    for entry, (figure, _) in read(sys.argv[1] if len(sys.argv) > 1 else "dv/known_issues.txt").items():
        print(f"{entry} {figure}")
