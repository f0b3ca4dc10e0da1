#!/usr/bin/env python3
"""Check one finished layout from the flow's reports and a timing run at each corner."""

import argparse
import json
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
CORNERS = ("WC", "BC")


def read_metrics(path):
    """The flow's metrics, keeping every value of a key written once per corner."""
    def collect(pairs):
        found = {}
        for key, value in pairs:
            found.setdefault(key, []).append(value)
        return found
    return json.loads(path.read_text(), object_pairs_hook=collect)


def metric(metrics, key, path):
    if key not in metrics:
        raise ValueError(f"{path.name}: no {key}")
    return metrics[key][0]


def read_power(path):
    """Total power per corner from the finish report's report_power section."""
    text = path.read_text()
    section = text.partition("finish report_power")[2]
    power = dict(re.findall(r"^Corner: (\w+)\n(?:.*\n)*?Total\s+\S+\s+\S+\s+\S+\s+(\S+)", section, re.M))
    missing = [corner for corner in CORNERS if corner not in power]
    if missing:
        raise ValueError(f"{path.name}: no report_power total for {', '.join(missing)}")
    return {corner: float(power[corner]) for corner in CORNERS}


def count_drc(path):
    return len(re.findall(r"^\s*violation type:", path.read_text(), re.M))


BUDGET_PORTS = ("i_rst_n", "i_dp_rst_n", "o_dp_rst_n", "i_llr_ready", "i_fd_ready", "o_llr_ready", "o_fd_ready")


def read_port_budget(path):
    """Input and output delays as applied by the tool, from the port paths of the timing run."""
    if not path.exists():
        raise ValueError(f"no port report {path.name}")
    delays = {}
    period = None
    for block in path.read_text().split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"^Endpoint: (\S+)", block, re.M).group(1)
        edges = re.findall(r"^\s*(-?[\d.]+)\s+-?[\d.]+\s+clock \S+ \(rise edge\)", block, re.M)
        input_delay = re.search(r"^\s*(-?[\d.]+)\s+-?[\d.]+\s+[\^v]?\s*input external delay", block, re.M)
        output_delay = re.search(r"^\s*(-?[\d.]+)\s+-?[\d.]+\s+output external delay", block, re.M)
        if len(edges) != 2 or (input_delay is None and output_delay is None):
            raise ValueError(f"{path.name}: cannot parse the path from {start} to {end}")
        period = float(edges[1]) - float(edges[0])
        if input_delay:
            kind = start if start in BUDGET_PORTS else "data input"
            delays.setdefault(kind, (start, float(input_delay.group(1))))
        if output_delay:
            kind = end if end in BUDGET_PORTS else "data output"
            delays.setdefault(kind, (end, -float(output_delay.group(1))))
    missing = [kind for kind in ("data input", "data output") if kind not in delays]
    if missing:
        raise ValueError(f"{path.name}: no path from a {' or to a '.join(missing)}")
    return period, delays


def run_sta(args, out):
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise ValueError("FLOW_HOME is not set")
    log = out.with_suffix(".sta.log")
    cmd = ["make", "-f", f"{flow}/Makefile", f"DESIGN_CONFIG={ROOT}/syn/pnr.mk", f"UNIT={args.unit}",
           f"BUILD={args.build}", f"WORK_HOME={args.work.resolve()}", "NUM_CORES=1",
           f"RUN_SCRIPT={ROOT}/syn/pnr_sta.tcl", "RUN_LOG_NAME_STEM=pnr_sta", f"PNR_OUT={out}", "run"]
    with log.open("w") as fh:
        rc = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT, timeout=3600).returncode
    summary = out.with_suffix(".sta")
    if rc != 0 or not summary.exists():
        raise ValueError(f"corner timing failed, see {log}")
    slack = {}
    nets = None
    for line in summary.read_text().splitlines():
        fields = line.split()
        if fields[0] in ("setup", "hold") and len(fields) == 4:
            slack[(fields[0], fields[1])] = (float(fields[2]), float(fields[3]))
        elif fields[0] == "nets" and len(fields) == 4:
            nets = tuple(int(field) for field in fields[1:])
        else:
            raise ValueError(f"{summary}: cannot parse line: {line}")
    missing = [f"{check} {corner}" for check in ("setup", "hold") for corner in CORNERS
               if (check, corner) not in slack]
    if missing or nets is None:
        raise ValueError(f"{summary}: missing {', '.join(missing) or 'net count'}")
    return slack, nets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", default="large", choices=["large", "small"])
    parser.add_argument("--work", type=pathlib.Path, help="the flow's WORK_HOME, default build/pnr/<unit>_<build>")
    args = parser.parse_args()

    name = f"{args.unit}_{args.build}"
    args.work = args.work or ROOT / "build" / "pnr" / name
    base = lambda kind: args.work / kind / "asap7" / name / "base"  # noqa: E731
    finish_json = base("logs") / "6_report.json"
    route_json = base("logs") / "5_2_route.json"
    finish_report = base("reports") / "6_finish.rpt"
    drc_report = base("reports") / "5_route_drc.rpt"
    required = [base("results") / "6_final.odb", base("results") / "6_final.sdc",
                base("results") / "6_final.spef", finish_json, route_json, finish_report]
    missing = [str(path) for path in required if not path.exists()]
    if missing:
        sys.exit("pnr: missing " + ", ".join(missing))

    out = ROOT / "build" / "pnr" / "reports" / name
    out.parent.mkdir(parents=True, exist_ok=True)
    problems = []
    try:
        finish = read_metrics(finish_json)
        route = read_metrics(route_json)
        area = metric(finish, "finish__design__instance__area", finish_json)
        utilization = metric(finish, "finish__design__instance__utilization", finish_json)
        cells = metric(finish, "finish__design__instance__count__stdcell", finish_json)
        macros = metric(finish, "finish__design__instance__count__macros", finish_json)
        setup_all = metric(finish, "finish__timing__setup__ws", finish_json)
        hold_all = metric(finish, "finish__timing__hold__ws", finish_json)
        drc = metric(route, "detailedroute__route__drc_errors", route_json)
        power = read_power(finish_report)
        slack, (nets, unrouted, routed_flag) = run_sta(args, out)
        period, delays = read_port_budget(out.with_suffix(".ports.rpt"))
    except (OSError, ValueError, subprocess.TimeoutExpired) as exc:
        sys.exit(f"pnr: {name}: {exc}")

    # the flow's own worst slack over both corners must agree with the corner run
    for check, flow_slack in (("setup", setup_all), ("hold", hold_all)):
        worst = min(slack[(check, corner)][0] for corner in CORNERS)
        if abs(worst - flow_slack) > 1.0:
            problems.append(f"{check} slack {worst:.1f} ps at the corners, {flow_slack:.1f} ps in {finish_json.name}")
    for (check, corner), (worst, tns) in sorted(slack.items()):
        if worst < 0:
            problems.append(f"{check} slack {worst:.1f} ps at {corner} (TNS {tns:.1f} ps)")
    if drc_report.exists() and count_drc(drc_report) != drc:
        problems.append(f"{drc_report.name} lists {count_drc(drc_report)} violations, the metrics {drc}")
    if drc > 0:
        problems.append(f"{drc} DRC violations after detailed routing")
    if unrouted > 0 or not routed_flag:
        problems.append(f"{unrouted} of {nets} signal nets unrouted")

    # an output of one unit and the input it drives split the period between them
    budget = delays["data input"][1] + delays["data output"][1]
    if abs(budget - period) > 0.5:
        problems.append(f"port delays add up to {budget:.1f} ps, not the period of {period:.1f} ps")

    rows = [
        ("block", f"{args.unit} ({args.build})"),
        ("standard cells", f"{cells:,}"),
        ("macros", f"{macros}"),
        ("area", f"{area:,.0f} um2"),
        ("utilization", f"{100 * utilization:.1f} %"),
        *[(f"{check} slack {corner}", f"{slack[(check, corner)][0]:.1f} ps")
          for check in ("setup", "hold") for corner in CORNERS],
        ("DRC violations", f"{drc}"),
        ("signal nets routed", f"{nets - unrouted:,} of {nets:,}"),
        *[(f"power {corner}", f"{1000 * power[corner]:.2f} mW") for corner in CORNERS],
        ("clock period", f"{period:.1f} ps"),
        *[(f"{kind} delay", f"{delay:.1f} ps" + ("" if kind == port else f" ({port})"))
          for kind, (port, delay) in delays.items()],
    ]
    text = "\n".join(f"{key:20s} {value}" for key, value in rows)
    text += "\n" + ("\n".join(f"FAIL {problem}" for problem in problems) if problems else "PASS") + "\n"
    out.with_suffix(".summary").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
