#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout results and their pass criteria
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

SLOW = "WC"
FAST = "BC"

PER_CORNER = ("setup_worst", "setup_total", "hold_worst", "hold_total")
SINGLE = ("std_cells", "macros", "cell_area", "macro_area", "core_area",
          "utilization", "hold_buffers", "hold_buffers_inputs",
          "hold_buffers_outputs", "hold_buffers_registers", "routed_nets",
          "unrouted_nets")

NUMBER = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
CORNER_LINE = re.compile(rf"^({'|'.join(PER_CORNER)})\s+(\w+)\s+{NUMBER}$")
SINGLE_LINE = re.compile(rf"^({'|'.join(SINGLE)})\s+{NUMBER}$")
DIE_LINE = re.compile(rf"^die_size\s+{NUMBER}\s+{NUMBER}$")
LATENCY_LINE = re.compile(rf"^clock_latency\s+(\w+)\s+{NUMBER}\s+{NUMBER}$")
NET_LINE = re.compile(r"^unrouted_net\s+\S+$")
PORT_LINE = re.compile(rf"^port_(setup|hold)_(inputs|outputs)\s+(\w+)\s+{NUMBER}$")

# Detailed router's violation report: one entry per marker
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    corners = {}
    single = {}
    die = None
    latency = {}
    ports = {}
    unrouted_names = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        match = CORNER_LINE.match(text)
        if match:
            corners.setdefault(match.group(2), {})[match.group(1)] = float(match.group(3))
            continue
        match = SINGLE_LINE.match(text)
        if match:
            single[match.group(1)] = float(match.group(2))
            continue
        match = DIE_LINE.match(text)
        if match:
            die = (float(match.group(1)), float(match.group(2)))
            continue
        match = PORT_LINE.match(text)
        if match:
            ports[(match.group(3), match.group(1), match.group(2))] = float(match.group(4))
            continue
        match = LATENCY_LINE.match(text)
        if match:
            latency[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        if NET_LINE.match(text):
            unrouted_names.append(text.split()[1])
            continue
        raise ReportError(f"{path}:{number}: cannot read {text!r}")

    for corner in (SLOW, FAST):
        missing = [name for name in PER_CORNER if name not in corners.get(corner, {})]
        if missing:
            raise ReportError(f"{path}: corner {corner} lacks {', '.join(missing)}")
    missing = [name for name in SINGLE if name not in single]
    if missing:
        raise ReportError(f"{path}: lacks {', '.join(missing)}")
    if die is None:
        raise ReportError(f"{path}: lacks die_size")
    missing = [corner for corner in (SLOW, FAST) if corner not in latency]
    if missing:
        raise ReportError(f"{path}: lacks clock_latency of {', '.join(missing)}")
    missing = [f"port_{kind}_{side} {corner}" for corner in (SLOW, FAST)
               for kind in ("setup", "hold") for side in ("inputs", "outputs")
               if (corner, kind, side) not in ports]
    if missing:
        raise ReportError(f"{path}: lacks {', '.join(missing)}")
    return corners, single, die, latency, ports, unrouted_names


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if DRC_ENTRY.match(line))


def read_paths(path):
    """Worst of the reported paths of each corner and check."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    worst = {}
    section = None
    start = end = None
    for line in path.read_text().splitlines():
        text = line.strip()
        header = re.match(r"^==== (\w+) (max|min)$", text)
        if header:
            section = (header.group(1), header.group(2))
            start = end = None
            continue
        if section is None:
            continue
        match = re.match(r"^Startpoint: (\S+)", text)
        if match:
            start = match.group(1)
            continue
        match = re.match(r"^Endpoint: (\S+)", text)
        if match:
            end = match.group(1)
            continue
        match = re.match(rf"^{NUMBER}\s+slack\b", text)
        if match:
            slack = float(match.group(1))
            if section not in worst or slack < worst[section][2]:
                worst[section] = (start, end, slack)
    for corner in (SLOW, FAST):
        for check in ("max", "min"):
            if (corner, check) not in worst:
                raise ReportError(f"{path}: no {check} path of {corner}")
    return worst


def main():
    parser = argparse.ArgumentParser(description="Read the layout reports and judge them")
    parser.add_argument("--reports", required=True, type=Path,
                        help="the flow's report folder of the design")
    args = parser.parse_args()

    try:
        corners, single, die, latency, ports, unrouted_names = read_signoff(
            args.reports / "6_signoff.rpt")
        drc = count_drc(args.reports / "5_route_drc.rpt")
        worst_paths = read_paths(args.reports / "6_signoff_paths.rpt")
    except ReportError as error:
        print(f"pnr: FAIL: {error}")
        return 1

    print(f"pnr: standard cells      {int(single['std_cells'])}")
    print(f"pnr: macros              {int(single['macros'])}")
    print(f"pnr: cell area           {single['cell_area']:.0f} um2")
    print(f"pnr: macro area          {single['macro_area']:.0f} um2")
    print(f"pnr: die                 {die[0]:.1f} x {die[1]:.1f} um")
    print(f"pnr: utilization         {single['utilization']:.1f}%")
    for corner in (SLOW, FAST):
        values = corners[corner]
        print(f"pnr: {corner} setup worst, total {values['setup_worst']:8.1f} ps {values['setup_total']:10.1f} ps")
        print(f"pnr: {corner} hold worst, total  {values['hold_worst']:8.1f} ps {values['hold_total']:10.1f} ps")
    for corner in (SLOW, FAST):
        print(f"pnr: {corner} clock latency       {latency[corner][0]:8.1f} to {latency[corner][1]:.1f} ps")
    for corner in (SLOW, FAST):
        for kind in ("setup", "hold"):
            print(f"pnr: {corner} {kind:5s} inputs, outputs {ports[(corner, kind, 'inputs')]:8.1f} ps "
                  f"{ports[(corner, kind, 'outputs')]:8.1f} ps")
    print(f"pnr: hold buffers        {int(single['hold_buffers'])}")
    print(f"pnr:   behind inputs     {int(single['hold_buffers_inputs'])}")
    print(f"pnr:   before outputs    {int(single['hold_buffers_outputs'])}")
    print(f"pnr:   between registers {int(single['hold_buffers_registers'])}")
    for (corner, check), (start, end, slack) in sorted(worst_paths.items()):
        kind = "setup" if check == "max" else "hold"
        print(f"pnr: {corner} worst {kind:5s} {slack:8.1f} ps  {start} -> {end}")
    print(f"pnr: router DRC          {drc}")
    print(f"pnr: routed nets         {int(single['routed_nets'])}")
    print(f"pnr: unrouted nets       {int(single['unrouted_nets'])}")
    for name in unrouted_names:
        print(f"pnr:   unrouted {name}")

    failures = []
    for corner in (SLOW, FAST):
        for check in ("setup", "hold"):
            if corners[corner][f"{check}_worst"] < 0.0:
                failures.append(f"negative {check} slack at {corner}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if single["unrouted_nets"]:
        failures.append(f"{int(single['unrouted_nets'])} unrouted nets")
    if single["macros"] != 3:
        failures.append(f"{int(single['macros'])} macros placed, 3 expected")

    for failure in failures:
        print(f"pnr: FAIL: {failure}")
    if not failures:
        print("pnr: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
