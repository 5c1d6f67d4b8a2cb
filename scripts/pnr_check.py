#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : sign-off checks of the layout reports
# ============================================================================
import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIDES = ("max", "min")
SIDE_NAME = {"max": "setup", "min": "hold"}

NUMBER = r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?"


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Sign-off report
# ----------------------------------------------------------------------------
def split_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            if name in sections:
                raise ReportError(f"{path}: section '{name}' appears twice")
            sections[name] = []
        elif name is None:
            if line.strip():
                raise ReportError(f"{path}: line before the first section: {line!r}")
        else:
            sections[name].append(line)
    return sections


def read_pairs(lines, keys, where):
    values = {}
    for line in lines:
        if not line.strip():
            continue
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip())
        if not match or match.group(1) not in keys:
            raise ReportError(f"{where}: unparsed line {line!r}")
        values[match.group(1)] = float(match.group(2))
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{where}: no {', '.join(missing)}")
    return values


PATH_HEADER = re.compile(r"(Startpoint|Endpoint|Path Group|Path Type|Corner|Scene): (.*)")
PATH_ROW = re.compile(rf"\s*(?:{NUMBER}\s+){{1,6}}(?:[\^v]\s+)?\S.*")
PATH_TEXT = re.compile(r"\s*(data arrival time|data required time|Delay\s+Time\s+Description|"
                       r"Time\s+Description|Cap\s+Slew\s+Delay\s+Time\s+Description|Fanout.*Description)\s*")
SLACK_ROW = re.compile(rf"\s*({NUMBER})\s+slack \((MET|VIOLATED)\)\s*")


def read_worst_path(lines, where):
    """Start, end, slack and the stage of the worst path, or None."""
    text = [line for line in lines if line.strip()]
    if text == ["No paths found."]:
        return None
    path = {"stages": []}
    for line in text:
        header = PATH_HEADER.fullmatch(line.strip())
        slack = SLACK_ROW.fullmatch(line)
        if header:
            path[header.group(1).lower().replace(" ", "_")] = header.group(2).strip()
        elif slack:
            if "slack" in path:
                raise ReportError(f"{where}: two slack lines")
            path["slack"] = float(slack.group(1))
        elif re.fullmatch(r"\s*-+\s*", line) or PATH_TEXT.fullmatch(line):
            continue
        elif re.fullmatch(r"\s+\((rising|falling) edge-triggered .*\)|\s+\((input|output) port.*\)", line):
            continue
        elif PATH_ROW.fullmatch(line):
            cells = re.findall(r"\(([A-Za-z0-9_]+)\)\s*$", line)
            if cells:
                path["stages"].append(cells[0])
        else:
            raise ReportError(f"{where}: unparsed line {line!r}")
    for key in ("startpoint", "endpoint", "slack"):
        if key not in path:
            raise ReportError(f"{where}: no {key}")
    return path


END_ROW = re.compile(rf"(\S+)(?: \(\S+\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)")


def read_failing_ends(lines, where):
    """Slacks of the failing ends."""
    slacks = []
    for line in lines:
        text = line.strip()
        if not text or text == "No paths found." or re.fullmatch(r"-+", text):
            continue
        if re.fullmatch(r"Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack", text):
            continue
        if re.fullmatch(r"(\w+ )?(max_delay/setup|min_delay/hold)( group \S+)?|Group: \S+|Corner: \S+|Scene: \S+", text):
            continue
        match = END_ROW.fullmatch(text)
        if not match:
            raise ReportError(f"{where}: unparsed line {line!r}")
        slacks.append(float(match.group(4)))
    return slacks


def read_drc(path):
    if not path.exists():
        raise ReportError(f"{path}: missing")
    count = 0
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif re.match(r"(srcs|bbox|congestion information|comment):? ", text) or text.startswith("bbox ="):
            continue
        else:
            raise ReportError(f"{path}: unparsed line {line!r}")
    return count


def read_peak_memory(log_dir):
    """Largest peak memory of any step, in GB, from the step logs."""
    peaks = []
    for log in sorted(log_dir.glob("*.log")):
        for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
            peaks.append(int(match.group(1)))
    if not peaks:
        raise ReportError(f"{log_dir}: no step logs with a peak memory")
    return max(peaks) / 1e6


def check_unit(run_dir):
    unit = run_dir.name
    base = run_dir / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    result = {"unit": unit, "problems": []}

    report = reports / "6_signoff.rpt"
    if not report.exists():
        raise ReportError(f"{report}: missing")
    sections = split_sections(report)
    expected = ["design", "routing", "end"]
    expected += [f"{kind} {corner} {side}" for corner in CORNERS for side in SIDES for kind in ("worst", "failing")]
    missing = [name for name in expected if name not in sections]
    if missing:
        raise ReportError(f"{report}: missing sections {', '.join(missing)}")
    extra = [name for name in sections if name not in expected]
    if extra:
        raise ReportError(f"{report}: unknown sections {', '.join(extra)}")

    result.update(read_pairs(sections["design"], ("cells", "area", "registers", "macros"), f"{report} design"))
    result.update(read_pairs(sections["routing"], ("nets", "unrouted"), f"{report} routing"))
    if result["unrouted"] > 0:
        result["problems"].append(f"{int(result['unrouted'])} nets unrouted")

    for corner in CORNERS:
        for side in SIDES:
            name = f"{SIDE_NAME[side]}_{corner}"
            worst = read_worst_path(sections[f"worst {corner} {side}"], f"{report} worst {corner} {side}")
            ends = read_failing_ends(sections[f"failing {corner} {side}"], f"{report} failing {corner} {side}")
            if worst is None:
                raise ReportError(f"{report}: no {SIDE_NAME[side]} path at {corner}")
            result[f"{name}_slack"] = worst["slack"]
            result[f"{name}_wns"] = min(worst["slack"], 0.0)
            result[f"{name}_worst"] = worst
            result[f"{name}_tns"] = sum(slack for slack in ends if slack < 0)
            result[f"{name}_failing"] = sum(1 for slack in ends if slack < 0)
            if worst["slack"] < 0 or result[f"{name}_failing"]:
                result["problems"].append(
                    f"{SIDE_NAME[side]} at {corner}: WNS {worst['slack']:.1f} ps, TNS {result[f'{name}_tns']:.1f} ps "
                    f"over {result[f'{name}_failing']} ends, worst from {worst['startpoint']} to {worst['endpoint']}")

    # The router's own count, then the check of the filled layout
    result["drc_route"] = read_drc(reports / "5_route_drc.rpt")
    result["drc_final"] = read_drc(reports / "6_drc.rpt")
    if result["drc_route"] or result["drc_final"]:
        result["problems"].append(f"DRC: {result['drc_route']} after routing, {result['drc_final']} after fill")

    time_file = run_dir / "time.txt"
    if not time_file.exists():
        raise ReportError(f"{time_file}: missing")
    match = re.search(rf"^({NUMBER}) (\d+)$", time_file.read_text(), re.M)
    if not match:
        raise ReportError(f"{time_file}: unparsed")
    result["minutes"] = float(match.group(1)) / 60
    result["peak_gb"] = read_peak_memory(logs)
    return result


# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
def check_eq(run_dir):
    """Exit status of the equivalence run and the result word that its script writes."""
    status_file = run_dir / "eq.status"
    result_file = run_dir / "eq" / "result.txt"
    for path in (status_file, result_file):
        if not path.exists():
            raise ReportError(f"{path}: missing")
    text = status_file.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{status_file}: unparsed {text!r}")
    code = int(text)
    word = result_file.read_text().strip()
    if not word:
        raise ReportError(f"{result_file}: empty")
    if (code == 0) != (word == "equal"):
        raise ReportError(f"{run_dir.name}: exit {code} disagrees with result {word!r}")
    return {"unit": run_dir.name, "code": code, "result": word}


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def load(path):
    if not path.exists():
        return None
    return json.loads(path.read_text())


def table(run_dirs):
    """Worst slack (ps, negative when failing), TNS (ps) and DRC after routing and after fill."""
    columns = ("unit", "cells", "area um2", "registers", "macros", "setup WC", "TNS", "hold WC", "TNS",
               "setup BC", "TNS", "hold BC", "TNS", "DRC", "routed", "equivalence", "minutes", "peak GB")
    rows = []
    ok = True
    for run_dir in run_dirs:
        unit = load(run_dir / "signoff.json")
        eq = load(run_dir / "eq.json")
        if unit is None or "error" in unit:
            rows.append((run_dir.name, "no result: " + (unit or {}).get("error", "no report")))
            ok = False
            continue
        if unit["problems"] or eq is None or eq.get("code") != 0:
            ok = False
        row = [unit["unit"], f"{unit['cells']:.0f}", f"{unit['area']:.0f}", f"{unit['registers']:.0f}",
               f"{unit['macros']:.0f}"]
        for corner in CORNERS:
            for side in SIDES:
                name = f"{SIDE_NAME[side]}_{corner}"
                row += [f"{unit[name + '_slack']:.1f}", f"{unit[name + '_tns']:.1f}"]
        row += [f"{unit['drc_route']:.0f}/{unit['drc_final']:.0f}", "yes" if unit["unrouted"] == 0 else "no",
                eq["result"] if eq else "not run", f"{unit['minutes']:.1f}", f"{unit['peak_gb']:.1f}"]
        rows.append(row)
    print(" | ".join(columns))
    for row in rows:
        print(" | ".join(row))
    for run_dir in run_dirs:
        unit = load(run_dir / "signoff.json")
        for problem in (unit or {}).get("problems", []):
            print(f"{run_dir.name}: {problem}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("unit", "eq", "table"))
    parser.add_argument("run_dirs", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    if args.mode == "table":
        return 0 if table(args.run_dirs) else 1

    run_dir = args.run_dirs[0]
    out = run_dir / ("signoff.json" if args.mode == "unit" else "eq.json")
    try:
        result = check_unit(run_dir) if args.mode == "unit" else check_eq(run_dir)
    except (ReportError, OSError) as error:
        out.write_text(json.dumps({"unit": run_dir.name, "error": str(error)}, indent=1))
        print(f"{run_dir.name}: {error}")
        return 1
    out.write_text(json.dumps(result, indent=1))
    if args.mode == "eq":
        print(f"{run_dir.name}: equivalence {result['result']}")
        return 0 if result["code"] == 0 else 1
    for problem in result["problems"]:
        print(f"{run_dir.name}: {problem}")
    print(f"{run_dir.name}: {'passes' if not result['problems'] else 'fails'} sign-off")
    return 0 if not result["problems"] else 1


if __name__ == "__main__":
    sys.exit(main())
