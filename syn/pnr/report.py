#!/usr/bin/env python3
"""Layout results of each unit."""

import re
import sys
from pathlib import Path

DESIGN_KEYS = ("cells", "macros", "cell_area", "macro_area", "die_area", "nets", "routed_nets")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TIMING_LINE = re.compile(
    r"^(?P<corner>\w+) (?P<check>setup|hold) wns (?P<wns>-?[\d.]+) tns (?P<tns>-?[\d.]+) "
    r"failing (?P<failing>\d+) endpoints (?P<endpoints>\d+)$"
)


EXCEPTIONS = (
    "set_false_path",
    "set_multicycle_path",
    "set_max_delay",
    "set_min_delay",
    "set_clock_groups",
    "set_disable_timing",
)


class ReportError(Exception):
    pass


def check_sdc(path, reference=False):
    """Every port delay comes as a min and max pair, and every exception has a reason above it.

    With reference set, every port delay must also count from a reference pin,
    as clock_insertion.tcl sets them after clock tree synthesis.
    """
    if not path.is_file():
        raise ReportError(f"missing {path}")
    delays = {}
    hold = {"set_input_delay": [], "set_output_delay": []}
    drives = {"set_driving_cell": 0, "set_load": 0}
    previous = ""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        words = line.split()
        if words and words[0] in ("set_input_delay", "set_output_delay"):
            bounds = {word for word in words if word in ("-min", "-max")}
            if len(bounds) != 1:
                raise ReportError(f"{path}:{number}: port delay without one of -min and -max")
            if reference and "-reference_pin" not in words:
                raise ReportError(f"{path}:{number}: port delay not timed from the reference register")
            clock = words[words.index("-clock") + 1] if "-clock" in words else ""
            target = f"{words[0]} {clock} {words[-1]}"
            delays.setdefault(target, set()).update(bounds)
            values = [float(word) for word in words if re.fullmatch(r"-?\d+(\.\d+)?", word)]
            if bounds == {"-min"} and values:
                hold[words[0]].append(values[0])
        if words and words[0] in drives:
            drives[words[0]] += 1
        if words and words[0] in EXCEPTIONS and not previous.startswith("#"):
            raise ReportError(f"{path}:{number}: {words[0]} without a reason above it")
        previous = line
    if not delays:
        raise ReportError(f"{path}: no port delays")
    for target, bounds in delays.items():
        if bounds != {"-min", "-max"}:
            raise ReportError(f"{path}: '{target}' lacks {({'-min', '-max'} - bounds).pop()}")
    for command, count in drives.items():
        if count == 0:
            raise ReportError(f"{path}: no {command}")
    if reference:
        # An input may assume no earlier change than every output is made to hold
        if not hold["set_input_delay"] or not hold["set_output_delay"]:
            raise ReportError(f"{path}: minimum port delays without values")
        assumed = max(hold["set_input_delay"])
        held = min(-value for value in hold["set_output_delay"])
        if assumed > held:
            raise ReportError(f"{path}: inputs assume {assumed} ps of hold, outputs hold {held} ps")


def read_results(path):
    """Parse the result script's report into design figures and slacks."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    design = {}
    timing = {}
    section = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if line.startswith("== "):
            section = line[3:]
            ended = section == "end"
            continue
        if section == "design":
            key, _, value = line.partition(" ")
            if key not in DESIGN_KEYS:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            design[key] = float(value)
        elif section == "timing":
            match = TIMING_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            timing[(match["corner"], match["check"])] = (float(match["wns"]), float(match["tns"]))
        else:
            raise ReportError(f"{path}:{number}: line outside a section")
    if not ended:
        raise ReportError(f"{path}: no end marker")
    missing = [key for key in DESIGN_KEYS if key not in design]
    missing += [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in timing]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return design, timing


def count_drc(path):
    """Count the violations left in the router's final DRC report."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith(("srcs:", "bbox =")):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def unit_result(work, unit):
    reports = work / unit / "reports" / "asap7" / unit / "base"
    check_sdc(work / unit / "results" / "asap7" / unit / "base" / "6_final.sdc", reference=True)
    design, timing = read_results(reports / "ks_results.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    passed = (
        design["routed_nets"] == design["nets"]
        and drc == 0
        and all(wns >= 0.0 for wns, _ in timing.values())
    )
    return design, timing, drc, passed


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py WORK_DIR UNIT...")
    work = Path(sys.argv[1])
    sdc = Path(__file__).resolve().parent / "constraint.sdc"
    try:
        check_sdc(sdc)
    except ReportError as error:
        sys.exit(f"FAIL {error}")
    print(f"== {sdc.name}: every port delay has a min and a max, inputs are driven, outputs loaded, every exception a reason")
    header = ["unit", "cells", "macros", "area um2", "die um2", "routed", "drc"]
    header += [f"{c} {k} wns/tns ps" for c in CORNERS for k in CHECKS]
    header.append("result")
    print(" | ".join(header))
    failed = 0
    for unit in sys.argv[2:]:
        try:
            design, timing, drc, passed = unit_result(work, unit)
        except (ReportError, ValueError) as error:
            print(f"{unit} | ERROR {error}")
            failed += 1
            continue
        row = [
            unit,
            f"{design['cells']:,.0f}",
            f"{design['macros']:.0f}",
            f"{design['cell_area'] + design['macro_area']:,.1f}",
            f"{design['die_area']:,.1f}",
            f"{design['routed_nets']:,.0f}/{design['nets']:,.0f}",
            str(drc),
        ]
        row += [f"{timing[(c, k)][0]:+.1f}/{timing[(c, k)][1]:.1f}" for c in CORNERS for k in CHECKS]
        row.append("pass" if passed else "FAIL")
        print(" | ".join(row))
        failed += not passed
    print(f"== {len(sys.argv) - 2 - failed} of {len(sys.argv) - 2} units pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
