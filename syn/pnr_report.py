#!/usr/bin/env python3
# ============================================================================
# pnr_report.py  Layout sign-off figures and pass criteria
# ============================================================================
"""Print the sign-off figures of one layout run, and fail on any unmet one."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "hk_top"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not JSON: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no figure {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is not a number ({value!r})")
    return value


# ---- Signoff report ------------------------------------------------------------
def parse_signoff(path):
    text = read_text(path)
    text, _, clock_text = text.partition("\nclock ")
    if not clock_text:
        raise ReportError(f"{path} has no clock tree section")
    figures = {"clock": parse_clock("clock " + clock_text, path)}
    for name in ("signal_nets", "unrouted_nets"):
        match = re.search(rf"^{name} (\d+)$", text, re.MULTILINE)
        if not match:
            raise ReportError(f"{path} has no line {name}")
        figures[name] = int(match.group(1))
    figures["unconstrained"] = parse_unconstrained(text, path)

    # Each section runs from its title to the next title, and holds the worst
    # path of each path group; the worst of them counts.
    sections = re.split(r"^path (setup|hold) (\w+)$", text, flags=re.MULTILINE)
    paths = {}
    for index in range(1, len(sections) - 2, 3):
        check, corner, body = sections[index], sections[index + 1], sections[index + 2]
        worst = None
        for block in re.split(r"^(?=Startpoint: )", body, flags=re.MULTILINE)[1:]:
            slack = re.findall(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", block,
                               re.MULTILINE)
            start = re.search(r"^Startpoint: (\S+)", block, re.MULTILINE)
            end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
            if len(slack) != 1 or not start or not end:
                raise ReportError(f"{path}: unparsed path under path {check} {corner}")
            value = float(slack[0][0])
            if worst is None or value < worst["slack"]:
                worst = {"slack": value, "start": start.group(1), "end": end.group(1)}
        if worst is None:
            raise ReportError(f"{path}: no path under path {check} {corner}")
        paths[(check, corner)] = worst
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in paths:
                raise ReportError(f"{path} has no path {check} {corner}")
    figures["paths"] = paths
    return figures


# ---- Unconstrained ports and endpoints ------------------------------------------
# One line per corner counts the ports without an input or output delay, the
# endpoints that no check times and the lines of the check not understood.
UNCONSTRAINED = re.compile(r"^unconstrained (\w+) ports (\d+) endpoints (\d+) unread (\d+)$")


def parse_unconstrained(text, path):
    counts = {}
    for line in re.findall(r"^unconstrained\b.*$", text, re.MULTILINE):
        match = UNCONSTRAINED.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line {line!r}")
        corner = match.group(1)
        if corner in counts:
            raise ReportError(f"{path}: two counts of unconstrained ports at {corner}")
        counts[corner] = {
            "ports": int(match.group(2)),
            "endpoints": int(match.group(3)),
            "unread": int(match.group(4)),
        }
    for corner in CORNERS:
        if corner not in counts:
            raise ReportError(f"{path} has no count of unconstrained ports at {corner}")
    return counts


# ---- Clock tree --------------------------------------------------------------------
# Each corner's section holds the latency report of clk. Its rising edge
# reaches every register, so the rise block gives the insertion delay (the
# latency from the earliest to the latest register) and the skew.
NUMBER = r"(-?\d+(?:\.\d+)?)"


def parse_clock(text, path):
    trees = {}
    for section in re.split(r"^(?=clock \w+$)", text, flags=re.MULTILINE):
        title = re.match(r"clock (\w+)$", section, re.MULTILINE)
        if not title:
            continue
        corner = title.group(1)
        rise = re.search(r"^rise -> rise$(.*?)(?:^fall -> fall$|\Z)", section,
                         re.MULTILINE | re.DOTALL)
        if not rise:
            raise ReportError(f"{path}: no rise edge of clk under clock {corner}")
        latency = re.search(rf"^\s*{NUMBER}\s+{NUMBER}\s+latency$", rise.group(1),
                            re.MULTILINE)
        skew = re.search(rf"^\s*{NUMBER}\s+skew$", rise.group(1), re.MULTILINE)
        if not latency or not skew:
            raise ReportError(f"{path}: unparsed latency or skew under clock {corner}")
        trees[corner] = {
            "earliest": float(latency.group(1)),
            "latest": float(latency.group(2)),
            "skew": float(skew.group(1)),
        }
    for corner in CORNERS:
        if corner not in trees:
            raise ReportError(f"{path} has no clock tree of corner {corner}")
    return trees


# ---- Router DRC ------------------------------------------------------------------
def parse_drc(log_dir):
    path = log_dir / "5_2_route.json"
    metrics = read_json(path)
    return int(metric(metrics, "detailedroute__route__drc_errors", path))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="flow working folder (WORK_HOME)")
    parser.add_argument("--build", required=True, help="flow variant, the build name")
    parser.add_argument("--out", help="summary file to write as well")
    args = parser.parse_args()

    work = Path(args.work)
    log_dir = work / "logs" / PLATFORM / DESIGN / args.build
    report_dir = work / "reports" / PLATFORM / DESIGN / args.build

    lines = []
    failures = []
    try:
        signoff = parse_signoff(report_dir / "6_signoff.rpt")
        drc = parse_drc(log_dir)
        final_path = log_dir / "6_report.json"
        final = read_json(final_path)
        cells = metric(final, "finish__design__instance__count__stdcell", final_path)
        cell_area = metric(final, "finish__design__instance__area__stdcell", final_path)
        macros = metric(final, "finish__design__instance__count__macros", final_path)
        macro_area = metric(final, "finish__design__instance__area__macros", final_path)
        utilization = metric(final, "finish__design__instance__utilization", final_path)
        core_area = metric(final, "finish__design__core__area", final_path)
    except ReportError as error:
        print(f"PNR FAILED {args.build}: {error}")
        return 1

    # ---- Figures -----------------------------------------------------------------
    lines.append(f"build                {args.build}")
    lines.append(f"signal nets          {signoff['signal_nets']}")
    lines.append(f"unrouted nets        {signoff['unrouted_nets']}")
    lines.append(f"router DRC errors    {drc}")
    for corner in CORNERS:
        for check in CHECKS:
            path = signoff["paths"][(check, corner)]
            lines.append(
                f"{check:5} slack {corner}     {path['slack']:8.1f} ps  "
                f"{path['start']} -> {path['end']}"
            )
    for corner in CORNERS:
        counts = signoff["unconstrained"][corner]
        lines.append(
            f"unconstrained {corner}     {counts['ports']} ports, {counts['endpoints']} endpoints"
        )
    for corner in CORNERS:
        tree = signoff["clock"][corner]
        lines.append(
            f"clock tree {corner}        insertion {tree['earliest']:.1f} to "
            f"{tree['latest']:.1f} ps, skew {tree['skew']:.1f} ps"
        )
    lines.append(f"standard cells       {int(cells)}")
    lines.append(f"cell area            {cell_area:.0f} um2")
    lines.append(f"macros               {int(macros)}")
    lines.append(f"macro area           {macro_area:.0f} um2")
    lines.append(f"core area            {core_area:.0f} um2")
    lines.append(f"utilization          {utilization * 100:.1f} %")

    # ---- Criteria ----------------------------------------------------------------
    if signoff["signal_nets"] == 0:
        failures.append("no signal nets found")
    if signoff["unrouted_nets"] != 0:
        failures.append(f"{signoff['unrouted_nets']} unrouted nets")
    if drc != 0:
        failures.append(f"{drc} router DRC errors")
    for corner in CORNERS:
        counts = signoff["unconstrained"][corner]
        listing = f"6_unconstrained_{corner}.rpt"
        if counts["ports"] != 0:
            failures.append(f"{counts['ports']} ports without input or output delay at "
                            f"{corner} ({listing})")
        if counts["endpoints"] != 0:
            failures.append(f"{counts['endpoints']} unconstrained endpoints at {corner} "
                            f"({listing})")
        if counts["unread"] != 0:
            failures.append(f"{counts['unread']} lines of the constraint check at {corner} "
                            f"not understood ({listing})")
    for (check, corner), path in sorted(signoff["paths"].items()):
        if path["slack"] < 0:
            failures.append(f"negative {check} slack at {corner}: {path['slack']} ps")

    verdict = f"PNR PASSED {args.build}" if not failures else f"PNR FAILED {args.build}"
    lines.extend(f"failed: {failure}" for failure in failures)
    lines.append(verdict)
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.out:
        Path(args.out).write_text(text)
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
