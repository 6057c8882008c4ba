#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# clock periods the layout must meet (575 MHz core, 156.25 MHz XGMII)
PERIODS = {"core": 1739.0, "tx": 6400.0, "rx": 6400.0}


def check(work, design):
    reports = Path(work) / "reports" / "asap7" / design / "base"
    results = Path(work) / "results" / "asap7" / design / "base"
    misses = []

    if not (results / "6_final.odb").is_file():
        misses.append("no final database, the flow did not finish")

    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        misses.append("no router DRC report")
    else:
        violations = drc.read_text().count("violation type")
        print(f"router DRC violations {violations}")
        if violations:
            misses.append(f"{violations} router DRC violations")

    timing = reports / "hg_timing_final.rpt"
    if not timing.is_file():
        misses.append("no post-route timing report")
        return misses
    text = timing.read_text()

    # worst slack per corner and check
    slack = {}
    for corner, kind, worst, total in re.findall(
        r"^(WC|BC)\s+(setup|hold)\s+routed\s+worst\s+(\S+) ps\s+total\s+(\S+) ps", text, re.M
    ):
        slack[(corner, kind)] = float(worst)
        print(f"{corner} {kind:5} worst {float(worst):8.1f} ps  total {float(total):10.1f} ps")
    for key in [("WC", "setup"), ("BC", "hold"), ("WC", "hold"), ("BC", "setup")]:
        if key not in slack:
            misses.append(f"no {key[1]} slack at {key[0]}")
        elif slack[key] < 0:
            misses.append(f"{key[1]} slack {slack[key]} ps at {key[0]}")

    # every clock at its required period
    clocks = dict(re.findall(r"^clock (\S+)\s+period\s+(\S+) ps", text, re.M))
    if not clocks:
        misses.append("no clocks in the timing report")
    for name, period in clocks.items():
        required = PERIODS.get(re.sub(r"\d+$", "", name))
        if required is None or abs(float(period) - required) > 0.05:
            misses.append(f"clock {name} at {period} ps, required {required}")

    unrouted = re.search(r"^unrouted nets (\d+)", text, re.M)
    if unrouted is None:
        misses.append("no unrouted net count")
    else:
        print(f"unrouted nets {unrouted.group(1)}")
        if int(unrouted.group(1)):
            misses.append(f"{unrouted.group(1)} unrouted nets")

    # check_setup names ports without an input or output delay
    constraints = text.split("port constraints", 1)[-1].split("Startpoint", 1)[0]
    if re.search(r"missing|no clock|unclocked", constraints, re.I):
        misses.append("ports or registers without constraints")
    return misses


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py <work folder> <design>")
    misses = check(sys.argv[1], sys.argv[2])
    for miss in misses:
        print(f"MISS {miss}")
    print(f"layout {sys.argv[2]} {'FAIL' if misses else 'PASS'}")
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
