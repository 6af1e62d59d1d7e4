#!/usr/bin/env python3
"""Print cells, macros, worst slack and the worst paths by unit from one
report written by syn/report.tcl. A missing report or section, or a line
that does not parse, is an error."""

import re
import sys

# Sections that are OpenSTA text for people; they are not parsed here.
FREE_TEXT = (
    "ten worst setup paths",
    "worst setup path, WC",
    "ten worst hold paths",
    "clock insertion delay",
)

REQUIRED = (
    "worst slack (ps)",
    "violations",
    "worst setup endpoints, WC (slack start end)",
    "cells",
    "cells by unit",
    "area (um2)",
    "run time",
    "inferred memories",
)

# Lines that a layout report must have in its routing section
ROUTING = ("signal nets", "nets without routing", "router DRC violations")

NUMBER = r"-?(?:\d+(?:\.\d*)?|inf|INF)"


class ReportError(Exception):
    pass


def unit_name(name):
    return name.replace("\\", "")


def unit_of(pin):
    # A pin is instance/pin, and a port has no slash. A flop of the top
    # module itself has no hierarchy in its instance name and counts under
    # "-", like the cells of the top module in the cell table.
    if "/" not in pin:
        return "(port)"
    instance = unit_name(pin.rsplit("/", 1)[0])
    match = re.match(r"^([^./]+)[./]", instance)
    return match.group(1) if match else "-"


def split_sections(lines):
    header = []
    sections = {}
    name = None
    for number, text in enumerate(lines, 1):
        if text.startswith("== "):
            name = text[3:].strip()
            sections[name] = []
        elif name is None:
            header.append((number, text))
        else:
            sections[name].append((number, text))
    return header, sections


def section_key(name):
    if name in REQUIRED:
        return name
    for key in REQUIRED:
        if name.startswith(key + " "):
            return key
    for key in FREE_TEXT:
        if name.startswith(key):
            return None
    for key in ("routing",):
        if name == key:
            return key
    raise ReportError(f"unknown section '{name}'")


def parse(path):
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error

    header, sections = split_sections(lines)
    result = {"clocks": [], "corners": {}, "paths": [], "units": {}, "macro_types": {}}

    def bad(number, text):
        raise ReportError(f"{path}:{number}: cannot parse '{text}'")

    for number, text in header:
        if not text.strip():
            continue
        match = re.fullmatch(r"design (\S+), stage (\S+), parameters \{(.*)\}", text)
        if match:
            result["design"], result["stage"], result["params"] = match.groups()
            continue
        match = re.fullmatch(r"clock (\S+) period (\S+) ps", text)
        if match:
            result["clocks"].append(match.groups())
            continue
        bad(number, text)

    found = set()
    for name, body in sections.items():
        key = section_key(name)
        if key is None:
            continue
        found.add(key)
        for number, text in body:
            if not text.strip():
                continue
            if key == "worst slack (ps)":
                if text.split() == ["corner", "setup_wns", "setup_tns", "hold_wns", "hold_tns"]:
                    continue
                match = re.fullmatch(rf"(\S+)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})", text.strip())
                if not match:
                    bad(number, text)
                result["corners"][match.group(1)] = [float(v) for v in match.groups()[1:]]
            elif key == "violations":
                match = re.fullmatch(r"(setup endpoints|hold endpoints|max slew|max capacitance) (\d+)", text)
                if not match:
                    bad(number, text)
                result[match.group(1)] = int(match.group(2))
            elif key.startswith("worst setup endpoints"):
                match = re.fullmatch(rf"path ({NUMBER}) (\S+) (\S+)", text)
                if not match:
                    bad(number, text)
                result["paths"].append((float(match.group(1)), match.group(2), match.group(3)))
            elif key == "cells":
                match = re.fullmatch(r"(cells \(without fill, tap and endcap\)|flops|latches|macros) (\d+)", text)
                if match:
                    result[match.group(1).split()[0]] = int(match.group(2))
                    continue
                match = re.fullmatch(r"  latch (\S+)", text)
                if match:
                    continue
                match = re.fullmatch(r"  (\S+)\s+(\d+)", text)
                if not match:
                    bad(number, text)
                result["macro_types"][match.group(1)] = int(match.group(2))
            elif key == "cells by unit":
                match = re.fullmatch(r"unit (\S+) cells (\d+) flops (\d+) macros (\d+)", text)
                if not match:
                    bad(number, text)
                result["units"][unit_name(match.group(1))] = [int(v) for v in match.groups()[1:]]
            elif key == "routing":
                match = re.fullmatch(r"(signal nets|nets without routing|router DRC violations) (\d+)", text)
                if not match:
                    bad(number, text)
                result[match.group(1)] = int(match.group(2))
            elif key == "area (um2)":
                match = re.fullmatch(rf"(core|standard cells|macros) ({NUMBER})", text)
                if not match:
                    bad(number, text)
                result["area " + match.group(1)] = float(match.group(2))
            elif key == "run time":
                match = re.fullmatch(r"flow steps (\d+) seconds (\d+)", text)
                if not match:
                    bad(number, text)
                result["steps"], result["seconds"] = int(match.group(1)), int(match.group(2))
            elif key == "inferred memories":
                # The flow's own memory table (mem_dump.py)
                if text in ("Source files actually used in the design:", "Memories found in the design:",
                            "Summary:"):
                    continue
                if re.fullmatch(r" \S+", text) or re.fullmatch(r"-+", text):
                    continue
                if re.fullmatch(r"\s*(Rows|\d+)\s*\|.*", text):
                    continue
                match = re.fullmatch(r"- ([^:]+): (.*)", text)
                if not match:
                    bad(number, text)
                result["memory " + match.group(1)] = match.group(2)

    missing = [key for key in REQUIRED if key not in found]
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")
    required = ["design", "cells", "flops", "macros", "setup endpoints", "hold endpoints",
                "area core", "area standard cells", "area macros", "seconds"]
    if result.get("stage") == "final":
        if "routing" not in found:
            raise ReportError(f"{path}: a layout report without a routing section")
        required += ROUTING
    for key in required:
        if key not in result:
            raise ReportError(f"{path}: no '{key}' line")
    for corner in ("WC", "BC"):
        if corner not in result["corners"]:
            raise ReportError(f"{path}: no {corner} line in the slack table")
    if result.get("memory Status") != "OK":
        raise ReportError(f"{path}: memory check status is {result.get('memory Status')}")
    if not result["paths"]:
        raise ReportError(f"{path}: no setup endpoints listed")
    return result


def release_line(report):
    """One line of layout figures, and the release criteria it misses."""
    missed = []
    if report.get("stage") != "final":
        missed.append("not a layout report")
    routed = report["signal nets"] - report["nets without routing"]
    if report["nets without routing"]:
        missed.append("unrouted nets")
    if report["router DRC violations"]:
        missed.append("router DRC")
    for corner in ("WC", "BC"):
        setup_wns, _, hold_wns, _ = report["corners"][corner]
        if setup_wns < 0:
            missed.append(f"setup at {corner}")
        if hold_wns < 0:
            missed.append(f"hold at {corner}")
    wc = report["corners"]["WC"]
    bc = report["corners"]["BC"]
    area = report["area standard cells"] + report["area macros"]
    text = (f"{report['design']:14} {'PASS' if not missed else 'FAIL'}  "
            f"nets {routed}/{report['signal nets']} routed, DRC {report['router DRC violations']}, "
            f"WC setup {wc[0]:.1f}/{wc[1]:.1f}, hold WC {wc[2]:.1f} BC {bc[2]:.1f}, "
            f"BC setup {bc[0]:.1f} ps, cells {report['cells']}, area {area:.1f} um2, "
            f"{report['seconds'] / 60:.0f} min")
    if missed:
        text += "  missed: " + ", ".join(missed)
    return text, missed


def main():
    arguments = sys.argv[1:]
    release = arguments[:1] == ["--release"]
    if release:
        arguments = arguments[1:]
    if len(arguments) != 1:
        sys.exit("usage: summary.py [--release] <report>")
    try:
        report = parse(arguments[0])
    except ReportError as error:
        sys.exit(f"summary.py: {error}")

    # One line per layout, failing on a missed criterion
    if release:
        if report.get("stage") != "final":
            sys.exit(f"summary.py: {arguments[0]} is not a layout report")
        text, missed = release_line(report)
        print(text)
        sys.exit(1 if missed else 0)

    print(f"design {report['design']}, stage {report['stage']}, parameters {{{report['params']}}}")
    print(f"cells {report['cells']}, flops {report['flops']}, latches {report.get('latches', 0)}, "
          f"macros {report['macros']}")
    print(f"area {report['area standard cells']:.1f} um2 of cells, {report['area macros']:.1f} um2 "
          f"of macros, core {report['area core']:.1f} um2")
    for corner in ("WC", "BC"):
        setup_wns, setup_tns, hold_wns, hold_tns = report["corners"][corner]
        print(f"{corner} setup WNS {setup_wns:.1f} ps, TNS {setup_tns:.1f} ps, "
              f"hold WNS {hold_wns:.1f} ps, TNS {hold_tns:.1f} ps")
    print(f"{report['setup endpoints']} failing setup endpoints, "
          f"{report['hold endpoints']} failing hold endpoints")
    for key in ROUTING:
        if key in report:
            print(f"{key} {report[key]}")
    print(f"flow run time {report['seconds'] / 60:.1f} min in {report['steps']} steps")

    # Per unit: cells, and the endpoints among the listed worst ones
    worst = {}
    failing = {}
    for slack, _, end in report["paths"]:
        unit = unit_of(end)
        worst[unit] = min(worst.get(unit, slack), slack)
        failing[unit] = failing.get(unit, 0) + (slack < 0)
    units = sorted(set(report["units"]) | set(worst))
    print()
    print(f"{'unit':24} {'cells':>9} {'flops':>8} {'macros':>7} {'worst slack':>12} {'failing':>8}")
    for unit in units:
        cells, flops, macros = report["units"].get(unit, ["", "", ""])
        slack = f"{worst[unit]:.1f}" if unit in worst else "-"
        print(f"{unit:24} {cells:>9} {flops:>8} {macros:>7} {slack:>12} {failing.get(unit, 0):>8}")
    print(f"(worst slack and failing count among the {len(report['paths'])} worst endpoints listed; "
          f"'-' holds cells with numbered names)")

    print()
    print("ten worst setup paths")
    for slack, start, end in sorted(report["paths"])[:10]:
        print(f"{slack:10.1f}  {unit_of(end):16} {start} -> {end}")


if __name__ == "__main__":
    main()
