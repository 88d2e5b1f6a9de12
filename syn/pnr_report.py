#!/usr/bin/env python3
"""Prints the layout figures of every unit; fails on a missing report, section or line, or a missed target."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = "core_clock"
CLOCK_PORT = "i_clk"
PERIOD = 3125.0
DELAY_KINDS = r"(?:min|max)_(?:rise|fall)"

CHECK_LINES = {
    "corner": re.compile(r"^corner (\S+) setup (-?\d+\.\d) hold (-?\d+\.\d)$"),
    "unrouted": re.compile(r"^unrouted nets (\d+)$"),
    "clock": re.compile(r"^clock (\S+) period (\d+\.\d) sources (\S+)$"),
    "ports": re.compile(r"^ports (\d+) without min or max delay (\d+)$"),
    "port": re.compile(rf"^port (\S+) (input|output) without ({DELAY_KINDS}(?: {DELAY_KINDS})*)$"),
}


class Unit:
    def __init__(self, work):
        self.work = work
        self.problems = []

    def problem(self, message):
        self.problems.append(message)

    def read(self, path):
        if not path.is_file():
            self.problem(f"{path}: missing")
            return None
        return path.read_text()

    def read_json(self, path):
        text = self.read(path)
        if text is None:
            return None
        try:
            return json.loads(text)
        except json.JSONDecodeError as error:
            self.problem(f"{path}: not JSON ({error})")
            return None

    def metric(self, metrics, path, key):
        if metrics is None:
            return None
        if key not in metrics:
            self.problem(f"{path}: no {key}")
            return None
        return metrics[key]


def read_checks(unit, path):
    text = unit.read(path)
    if text is None:
        return None
    slack = {}
    unrouted = None
    clock = None
    ports = None
    bare = []
    for line in text.splitlines():
        kind = match = None
        for name, pattern in CHECK_LINES.items():
            match = pattern.match(line)
            if match:
                kind = name
                break
        if kind is None:
            unit.problem(f"{path}: cannot parse '{line}'")
        elif kind == "corner":
            if match.group(1) in slack:
                unit.problem(f"{path}: corner {match.group(1)} twice")
            slack[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif kind == "port":
            bare.append(f"{match.group(1)} {match.group(3)}")
        elif {"unrouted": unrouted, "clock": clock, "ports": ports}[kind] is not None:
            unit.problem(f"{path}: second {kind} line '{line}'")
        elif kind == "unrouted":
            unrouted = int(match.group(1))
        elif kind == "clock":
            clock = (match.group(1), float(match.group(2)), match.group(3))
        else:
            ports = (int(match.group(1)), int(match.group(2)))

    if sorted(slack) != sorted(CORNERS):
        unit.problem(f"{path}: corners {sorted(slack)}, expected {sorted(CORNERS)}")
    if unrouted is None:
        unit.problem(f"{path}: no unrouted count")
    if clock is None:
        unit.problem(f"{path}: no {CLOCK} line")
    if ports is None:
        unit.problem(f"{path}: no port delay count")
    elif ports[1] != len(bare):
        unit.problem(f"{path}: {ports[1]} ports without a min or max delay, but {len(bare)} listed")
    return slack, unrouted, clock, ports, bare


def unit_figures(work):
    unit = Unit(work)
    if not work.is_dir():
        unit.problem(f"{work}: no work folder")
        return None, unit.problems
    nicknames = sorted(path.name for path in (work / "logs/asap7").glob("*"))
    if len(nicknames) != 1:
        unit.problem(f"{work}: expected the logs of one design, found {nicknames}")
        return None, unit.problems
    logs = work / "logs/asap7" / nicknames[0] / "base"
    reports = work / "reports/asap7" / nicknames[0] / "base"

    finish_path = logs / "6_report.json"
    finish = unit.read_json(finish_path)
    macros = unit.metric(finish, finish_path, "finish__design__instance__count__macros")
    core_area = unit.metric(finish, finish_path, "finish__design__core__area")
    stdcells = unit.metric(finish, finish_path, "finish__design__instance__count__stdcell")
    taps = unit.metric(finish, finish_path, "finish__design__instance__count__class:tap_cell")

    checks = read_checks(unit, reports / "6_pnr_checks.rpt")

    drc_path = reports / "5_route_drc.rpt"
    drc_text = unit.read(drc_path)
    drc = None if drc_text is None else len(re.findall(r"^\s*violation type:", drc_text, re.M))
    route_path = logs / "5_2_route.json"
    route_drc = unit.metric(unit.read_json(route_path), route_path, "detailedroute__route__drc_errors")
    if drc is not None and route_drc is not None and route_drc != drc:
        unit.problem(f"{drc_path}: {drc} violations, the route metrics say {route_drc}")

    seconds = 0.0
    memory = 0
    steps = 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for line in log.read_text().splitlines():
            match = re.match(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, rest, kilobytes = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                memory = max(memory, int(kilobytes))
                steps += 1
    if steps == 0:
        unit.problem(f"{logs}: no step times")

    if unit.problems:
        return None, unit.problems
    slack, unrouted, clock, ports, bare = checks
    figures = {
        "cells": stdcells - taps,
        "macros": macros,
        "core_area": core_area,
        "slack": slack,
        "unrouted": unrouted,
        "drc": drc,
        "clock": clock,
        "ports": ports,
        "bare": bare,
        "minutes": seconds / 60,
        "memory": memory / 2**20,
    }
    return figures, []


def misses(figures):
    found = []
    for corner in CORNERS:
        setup, hold = figures["slack"][corner]
        if setup < 0:
            found.append(f"{corner} setup slack {setup:.1f} ps")
        if hold < 0:
            found.append(f"{corner} hold slack {hold:.1f} ps")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    name, period, sources = figures["clock"]
    if name != CLOCK or sources != CLOCK_PORT:
        found.append(f"clock {name} on {sources}, expected {CLOCK} on {CLOCK_PORT}")
    if period != PERIOD:
        found.append(f"clock period {period:.1f} ps, expected {PERIOD:.1f}")
    checked, bare = figures["ports"]
    if checked == 0:
        found.append("no port checked for delays")
    if bare:
        shown = ", ".join(figures["bare"][:4]) + (" ..." if bare > 4 else "")
        found.append(f"{bare} ports without a min or max delay ({shown})")
    return found


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        sys.exit("pnr_report: no unit given")
    header = f"{'unit':22s} {'cells':>7s} {'macros':>6s} {'core um2':>9s}"
    for corner in CORNERS:
        header += f" {corner + ' setup':>9s} {corner + ' hold':>8s}"
    header += f" {'unrouted':>8s} {'drc':>5s} {'period':>7s} {'no delay':>8s} {'minutes':>7s} {'peak GB':>7s}"
    print(header)

    incomplete = []
    missed = []
    for unit in units:
        figures, problems = unit_figures(build / unit.replace(":", "_lanes"))
        if problems:
            incomplete.append(unit)
            for problem in problems:
                print(f"{unit:22s} {problem}")
            continue
        line = f"{unit:22s} {figures['cells']:7d} {figures['macros']:6d} {figures['core_area']:9.0f}"
        for corner in CORNERS:
            line += f" {figures['slack'][corner][0]:9.1f} {figures['slack'][corner][1]:8.1f}"
        line += f" {figures['unrouted']:8d} {figures['drc']:5d} {figures['clock'][1]:7.1f} {figures['ports'][1]:8d}"
        print(line + f" {figures['minutes']:7.0f} {figures['memory']:7.1f}")
        found = misses(figures)
        if found:
            missed.append((unit, found))

    print(
        f"targets: no negative slack at either corner, no unrouted net, no DRC violation, "
        f"{CLOCK} on {CLOCK_PORT} at {PERIOD:.0f} ps, a min and a max delay on every other port"
    )
    for unit, found in missed:
        print(f"{unit} misses: {', '.join(found)}")
    if incomplete:
        print(f"no figures for {len(incomplete)} of {len(units)} units: {' '.join(incomplete)}")
    if incomplete or missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
