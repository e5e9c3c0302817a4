#!/usr/bin/env python3
"""Check the routed layout against the sign-off targets."""

import argparse
import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
PATH_KINDS = ("worst", "inputs", "outputs", "reset")
COUNTS = ("cells", "macros", "physical", "nets", "unrouted")

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
CORNER_LINE = re.compile(rf"^(\w+) (setup|hold) (worst|failing|inputs|outputs|reset) ({NUMBER}|none)$")
COUNT_LINE = re.compile(r"^(\w+) (\d+)$")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;$")
DELAY_LINE = re.compile(
    rf"^set_(input|output)_delay ({NUMBER}) -clock \[get_clocks \{{\w+\}}\]"
    r"((?: -(?:min|max|rise|fall|add_delay))+)(?: -reference_pin \[get_pins \{([^}]+)\}\])?"
    r" \[get_ports \{([^}]+)\}\]$"
)
CLOCK_LINE = re.compile(
    rf"^create_clock -name \w+ -period {NUMBER}(?: -waveform \{{[^}}]*\}})?(?: \[get_ports \{{(\S+)\}}\])?\s*$"
)


class Checker:
    def __init__(self):
        self.failures = []

    def fail(self, message):
        self.failures.append(message)
        print(f"FAIL {message}")

    def passed(self, message):
        print(f"ok   {message}")

    def read(self, path):
        if not path.is_file():
            self.fail(f"missing report {path}")
            return None
        return path.read_text().splitlines()


def read_figures(checker, path, corners):
    """Read the figures that the flow's last step wrote, one per line."""
    lines = checker.read(path)
    if lines is None:
        return None, None
    slack = {}
    counts = {}
    for number, line in enumerate(lines, 1):
        if match := CORNER_LINE.match(line):
            corner, check, kind, value = match.groups()
            slack[(corner, check, kind)] = None if value == "none" else float(value)
        elif match := COUNT_LINE.match(line):
            counts[match.group(1)] = int(match.group(2))
        else:
            checker.fail(f"{path.name}:{number}: unparsed line: {line}")

    # Require every figure
    for corner in corners:
        for check in CHECKS:
            for kind in PATH_KINDS + ("failing",):
                if (corner, check, kind) not in slack:
                    checker.fail(f"{path.name}: no {kind} figure for {check} at {corner}")
    for name in COUNTS:
        if name not in counts:
            checker.fail(f"{path.name}: no count of {name}")
    return slack, counts


def check_timing(checker, slack, corners):
    for corner in corners:
        for check in CHECKS:
            failing = slack.get((corner, check, "failing"))
            worst = slack.get((corner, check, "worst"))
            if worst is None or failing is None:
                continue
            if worst < 0 or failing > 0:
                checker.fail(f"{corner} {check}: worst slack {worst} ps, {failing:.0f} failing endpoints")
            else:
                checker.passed(f"{corner} {check}: worst slack {worst} ps")

            # Port and reset paths must be timed, not left out
            for kind in ("inputs", "outputs", "reset"):
                key = (corner, check, kind)
                if key in slack and slack[key] is None:
                    checker.fail(f"{corner} {check}: no timed path through the {kind}")


def check_routing(checker, counts, drc_path):
    if counts.get("unrouted") is not None:
        if counts["unrouted"] > 0:
            checker.fail(f"{counts['unrouted']} of {counts.get('nets')} nets are not routed")
        else:
            checker.passed(f"all {counts.get('nets')} nets routed")

    # Count the router's DRC violations, one block per violation type line
    lines = checker.read(drc_path)
    if lines is None:
        return
    violations = 0
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if text.startswith("violation type:"):
            violations += 1
        elif not (text == "" or text.startswith(("srcs:", "bbox", "comment:"))):
            checker.fail(f"{drc_path.name}:{number}: unparsed line: {line}")
    if violations > 0:
        checker.fail(f"{violations} DRC violations after routing")
    else:
        checker.passed("no DRC violations after routing")


def read_ports(checker, netlist_path, top):
    """Return the bits of every port of the top module of the netlist."""
    ports = {"input": set(), "output": set(), "inout": set()}
    if not netlist_path.is_file():
        checker.fail(f"missing netlist {netlist_path}")
        return ports
    in_top = False
    with netlist_path.open() as netlist:
        for line in netlist:
            if line.startswith(f"module {top}"):
                in_top = True
                continue
            if not in_top:
                continue
            if line.startswith("endmodule"):
                break
            if match := PORT_LINE.match(line):
                direction, msb, lsb, name = match.groups()
                if msb is None:
                    ports[direction].add(name)
                else:
                    low, high = sorted((int(msb), int(lsb)))
                    ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        checker.fail(f"no ports of {top} found in {netlist_path}")
    return ports


def check_constraints(checker, sdc_path, ports):
    lines = checker.read(sdc_path)
    if lines is None:
        return
    delays = {(direction, bound): set() for direction in ("input", "output") for bound in ("min", "max")}
    clocks = set()
    references = set()
    for number, line in enumerate(lines, 1):
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY_LINE.match(line)
            if not match:
                checker.fail(f"{sdc_path.name}:{number}: unparsed line: {line}")
                continue
            direction, _, options, reference, port = match.groups()
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in options.split()]
            for bound in bounds or ("min", "max"):
                delays[(direction, bound)].add(port)
            references.add(reference)
        elif line.startswith("create_clock"):
            if match := CLOCK_LINE.match(line):
                if match.group(1):
                    clocks.add(match.group(1))
            else:
                checker.fail(f"{sdc_path.name}:{number}: unparsed line: {line}")
        elif line.startswith(("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay")):
            checker.fail(f"{sdc_path.name}:{number}: timing exception left in the routed constraints")

    if not clocks:
        checker.fail(f"{sdc_path.name}: no clock on a port")

    # Port delays count from the clock arrival at one register, at each corner
    if None in references:
        checker.fail(f"{sdc_path.name}: port delays without a reference pin")
    elif len(references) > 1:
        checker.fail(f"{sdc_path.name}: port delays on {len(references)} reference pins")
    elif references:
        checker.passed(f"port delays count from {references.pop()}")
    if ports["inout"]:
        checker.fail(f"{len(ports['inout'])} inout ports, which the constraints do not cover")

    # Every data port needs both a minimum and a maximum delay
    for direction in ("input", "output"):
        expected = ports[direction] - clocks
        for bound in ("min", "max"):
            missing = expected - delays[(direction, bound)]
            if missing:
                example = sorted(missing)[0]
                checker.fail(f"{len(missing)} {direction} ports without a {bound} delay, such as {example}")
            else:
                checker.passed(f"{bound} {direction} delay on all {len(expected)} {direction} ports")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="the flow's reports folder")
    parser.add_argument("results", type=Path, help="the flow's results folder")
    parser.add_argument("--top", required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    arguments = parser.parse_args()

    checker = Checker()
    print(f"== check layout: {arguments.reports}")

    slack, counts = read_figures(checker, arguments.reports / "6_layout.rpt", arguments.corners)
    if slack is not None:
        check_timing(checker, slack, arguments.corners)
        check_routing(checker, counts, arguments.reports / "5_route_drc.rpt")
        print(f"     {counts.get('cells')} cells, {counts.get('macros')} macros, "
              f"{counts.get('physical')} tap and filler cells")

    ports = read_ports(checker, arguments.results / "6_final.v", arguments.top)
    check_constraints(checker, arguments.results / "6_final.sdc", ports)

    for name in ("6_final.v", "6_final.sdc", "6_final.def", "6_final.gds"):
        if not (arguments.results / name).is_file():
            checker.fail(f"missing result {name}")

    if checker.failures:
        print(f"== check layout: {len(checker.failures)} failures")
        return 1
    print("== check layout: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
