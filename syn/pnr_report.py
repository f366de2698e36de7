#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
NUMBER_LINE = re.compile(r"^(.*?) (-?\d+(?:\.\d+)?)$")
ROUTER_COUNT = re.compile(r"Number of violations = (\d+)\.?\s*$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def sections(lines, path):
    result = {}
    name = None
    for number, line in enumerate(lines, 1):
        if line.startswith("== "):
            name = line[3:].strip()
            if name in result:
                raise ReportError(f"{path}:{number}: section '{name}' repeats")
            result[name] = []
        elif name is None:
            if line.strip():
                raise ReportError(f"{path}:{number}: text before the first section")
        else:
            result[name].append((number, line))
    return result


def section(parts, name, path):
    if name not in parts:
        raise ReportError(f"{path}: no section '{name}'")
    return parts[name]


def figures(lines, path, unrouted):
    values = {}
    for number, line in lines:
        if not line.strip():
            continue
        if line.startswith("unrouted "):
            unrouted.append(line.split(" ", 1)[1])
            continue
        match = NUMBER_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        values[match.group(1)] = float(match.group(2))
    return values


def worst_slack(lines, path, name):
    slacks = []
    for number, line in lines:
        if "slack" in line:
            match = SLACK.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
            slacks.append(float(match.group(1)))
        elif "No paths" in line:
            raise ReportError(f"{path}:{number}: no timed path in '{name}'")
    if not slacks:
        raise ReportError(f"{path}: section '{name}' holds no slack")
    return min(slacks)


def drc_count(path):
    lines = read(path)
    count = 0
    for number, line in enumerate(lines, 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith(("\t", " ")):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def router_count(path):
    counts = []
    for number, line in enumerate(read(path), 1):
        if "Number of violations" in line:
            match = ROUTER_COUNT.search(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{path}: no violation count from the router")
    return counts[-1]


def control_sources(lines, path):
    clocks = {}
    clears = {}
    for number, line in lines:
        if not line.strip():
            continue
        match = re.match(r"^(clock|clear) pins from (.+) (\d+)$", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        target = clocks if match.group(1) == "clock" else clears
        target[match.group(2)] = int(match.group(3))
    if not clocks or not clears:
        raise ReportError(f"{path}: section 'controls' lacks clock or clear pins")
    return clocks, clears


def bad_controls(clocks, clears):
    bad = [f"clock pins from {source}" for source in clocks if source != "port clk"]
    bad += [f"clear pins from {source}" for source in clears
            if not (source == "port rst_n" or source.startswith(("u_rst_sync.", "tie ")))]
    return bad


def main():
    parser = argparse.ArgumentParser(
        description="Print routed nets, router DRC count and worst slack per corner of a layout.")
    parser.add_argument("reports", type=Path, help="the layout's reports folder")
    parser.add_argument("logs", type=Path, help="the layout's logs folder")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--check", action="store_true",
                        help="fail on an unrouted net, a DRC violation, negative slack at any corner, "
                             "or a clock or clear pin reached through more than buffers and inverters")
    args = parser.parse_args()

    try:
        signoff = args.reports / "6_signoff.rpt"
        parts = sections(read(signoff), signoff)
        unrouted = []
        area = figures(section(parts, "area", signoff), signoff, unrouted)
        nets = figures(section(parts, "nets", signoff), signoff, unrouted)
        for key in ("standard cells", "macros", "standard cell area", "macro area", "core area", "utilization"):
            if key not in area:
                raise ReportError(f"{signoff}: no '{key}' in section 'area'")
        for key in ("signal nets", "routed nets"):
            if key not in nets:
                raise ReportError(f"{signoff}: no '{key}' in section 'nets'")
        clocks, clears = control_sources(section(parts, "controls", signoff), signoff)
        slack = {}
        for corner in args.corners:
            for check in ("setup", "hold"):
                name = f"{check} {corner}"
                slack[name] = worst_slack(section(parts, name, signoff), signoff, name)
        drc = drc_count(args.reports / "5_route_drc.rpt")
        logged = router_count(args.logs / "5_2_route.log")
        if logged != drc:
            raise ReportError(f"the router's log counts {logged} violations, its report {drc}")
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    print(f"standard cells      {int(area['standard cells'])}")
    print(f"macros              {int(area['macros'])}")
    print(f"standard cell area  {area['standard cell area']:.1f} um2")
    print(f"macro area          {area['macro area']:.1f} um2")
    print(f"core area           {area['core area']:.1f} um2")
    print(f"utilization         {area['utilization']:.1f}%")
    print(f"routed nets         {int(nets['routed nets'])} of {int(nets['signal nets'])}")
    for name in unrouted:
        print(f"  unrouted {name}")
    print(f"router DRC          {drc}")
    for source, count in clocks.items():
        print(f"clock pins          {count} from {source}")
    for source, count in clears.items():
        print(f"clear pins          {count} from {source}")
    for name, value in slack.items():
        print(f"worst {name:<12} {value:.2f} ps")

    if args.check:
        failures = []
        if nets["routed nets"] != nets["signal nets"] or unrouted:
            failures.append("unrouted nets")
        if drc:
            failures.append("router DRC violations")
        failures += [f"negative {name} slack" for name, value in slack.items() if value < 0]
        failures += bad_controls(clocks, clears)
        if failures:
            print("layout fails: " + ", ".join(failures))
            return 1
        print("layout passes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
