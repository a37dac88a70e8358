#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def sections(text):
    # The finish report is a run of blocks, each a rule of '=', a title line,
    # a rule of '-' and the body.
    found = {}
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.startswith("=====") and index + 2 < len(lines) and lines[index + 2].startswith("-----"):
            body = []
            for rest in lines[index + 3:]:
                if rest.startswith("====="):
                    break
                body.append(rest)
            found[lines[index + 1].strip()] = body
    return found


def number(text, pattern, what):
    match = re.fullmatch(pattern, text.strip())
    if not match:
        raise ReportError(f"cannot parse {what}: {text.strip()!r}")
    return float(match.group(1))


def unit_figures(pnr_dir, unit):
    design = f"vgv_{unit}"
    reports = pnr_dir / unit / "reports" / "asap7" / design / "base"
    logs = pnr_dir / unit / "logs" / "asap7" / design / "base"
    figures = {}

    # SLACK PER CORNER, ASYNCHRONOUS PINS AND ROUTING
    corner_lines = [l for l in read(reports / "6_corners.rpt").splitlines() if l.strip()]
    expected = [f"{c} {k}" for c in CORNERS for k in ("setup", "hold")] + ["async pins"]
    if len(corner_lines) > 4 and corner_lines[4] != "async pins 0":
        expected += [f"{c} async {k}" for c in CORNERS for k in ("setup", "hold")]
    expected += ["unrouted nets", "routed"]
    if len(corner_lines) != len(expected):
        raise ReportError(f"{reports / '6_corners.rpt'} has {len(corner_lines)} lines, not {len(expected)}")
    for line, key in zip(corner_lines, expected):
        if not line.startswith(key + " "):
            raise ReportError(f"6_corners.rpt: expected '{key}', found {line!r}")
        value = line[len(key):].strip()
        if key == "routed":
            if value not in ("yes", "no"):
                raise ReportError(f"6_corners.rpt: cannot parse {line!r}")
            figures["routed"] = value == "yes"
        elif key in ("unrouted nets", "async pins"):
            figures[key] = int(number(value, r"(\d+)", line))
        else:
            # An asynchronous pin with no timed path to a flop is a fault.
            figures[key] = number(value, r"(-?\d+(?:\.\d+)?)", line)
    figures["unrouted"] = figures.pop("unrouted nets")

    # The worst slack of the finish report covers every corner, so it must
    # equal the worst of the corners timed alone.
    finish = sections(read(reports / "6_finish.rpt"))
    body = finish.get("finish report_worst_slack")
    if body is None:
        raise ReportError("6_finish.rpt has no report_worst_slack section")
    body = [l for l in body if l.strip()]
    # This flow prints the setup line always and the hold line only in some versions.
    if len(body) not in (1, 2):
        raise ReportError(f"6_finish.rpt: report_worst_slack has {len(body)} lines, not 1 or 2")
    overall = {"setup": number(body[0], r"worst slack max (-?\d+(?:\.\d+)?)", "finish setup slack")}
    if len(body) == 2:
        overall["hold"] = number(body[1], r"worst slack min (-?\d+(?:\.\d+)?)", "finish hold slack")
    for kind, value in overall.items():
        worst = min(figures[f"{c} {kind}"] for c in CORNERS)
        if abs(worst - value) > 1.0:
            raise ReportError(f"{kind} slack {worst} of the corners differs from {value} in 6_finish.rpt")

    # DETAILED ROUTING
    route_log = read(logs / "5_2_route.log")
    if "Complete detail routing." not in route_log:
        raise ReportError("5_2_route.log does not show the end of detailed routing")
    counts = re.findall(r"Number of violations = (\d+)\.", route_log)
    if not counts:
        raise ReportError("5_2_route.log has no violation count")
    figures["drc"] = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.M))
    if listed != figures["drc"]:
        raise ReportError(f"5_route_drc.rpt lists {listed} violations, the route log {figures['drc']}")

    # CELLS AND AREA
    try:
        metrics = json.loads(read(logs / "6_report.json"))
        figures["cells"] = int(metrics["finish__design__instance__count__stdcell"])
        figures["area"] = float(metrics["finish__design__instance__area__stdcell"])
    except (ValueError, KeyError) as error:
        raise ReportError(f"6_report.json: no cell count or area ({error})")
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_DIR UNIT...")
    pnr_dir = Path(sys.argv[1])
    columns = [f"{c} {k}" for c in CORNERS for k in ("setup", "hold")]
    print(f"{'unit':<6}" + "".join(f"{c:>11}" for c in columns)
          + f"{'unrouted':>10}{'DRC':>6}{'cells':>9}{'area um2':>10}  result")
    failed = False
    for unit in sys.argv[2:]:
        try:
            figures = unit_figures(pnr_dir, unit)
        except ReportError as error:
            print(f"{unit:<6}  not read: {error}")
            failed = True
            continue
        faults = [c for c in columns if figures[c] < 0]
        async_columns = [f"{c} async {k}" for c in CORNERS for k in ("setup", "hold")]
        if figures["async pins"]:
            faults += [c for c in async_columns if figures[c] < 0]
        if figures["unrouted"] or not figures["routed"]:
            faults.append("unrouted nets")
        if figures["drc"]:
            faults.append("DRC")
        failed |= bool(faults)
        print(f"{unit:<6}" + "".join(f"{figures[c]:>11.1f}" for c in columns)
              + f"{figures['unrouted']:>10}{figures['drc']:>6}{figures['cells']:>9}"
              + f"{figures['area']:>10.1f}  " + (", ".join(faults) or "pass"))
        if figures["async pins"]:
            print(f"{'':<6}asynchronous pins ({figures['async pins']}): "
                  + ", ".join(f"{c} {figures[c]:.1f}" for c in async_columns))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
