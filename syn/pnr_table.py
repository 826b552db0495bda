#!/usr/bin/env python3
"""Write the table of routed units into doc/implementation.rst from the flow's reports."""

import argparse
import json
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
DOC = ROOT / "doc" / "implementation.rst"
START = ".. pnr table start"
END = ".. pnr table end"
CORNERS = ("WC", "BC")


class MissingReport(Exception):
    pass


def read_signoff(path):
    if not path.exists():
        raise MissingReport(f"{path} is missing")
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value.strip()
    wanted = ["signal_nets", "routed_nets"]
    wanted += [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
    absent = [key for key in wanted if key not in fields]
    if absent:
        raise MissingReport(f"{path} has no {', '.join(absent)}")
    return fields


def read_metric(path, key):
    if not path.exists():
        raise MissingReport(f"{path} is missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise MissingReport(f"{path} has no {key}")
    return metrics[key]


def unit_row(build, name, cores):
    unit, _, variant = name.partition(":")
    variant = variant or "base"
    reports = build / "reports" / "asap7" / unit / variant
    logs = build / "logs" / "asap7" / unit / variant
    signoff = read_signoff(reports / "wbl_signoff.txt")
    cells = read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    macros = read_metric(logs / "6_report.json", "finish__design__instance__count__macros")
    area = read_metric(logs / "6_report.json", "finish__design__instance__area")
    die = read_metric(logs / "6_report.json", "finish__design__die__area")
    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    return [
        f"``{unit}``",
        f"{cells:,}",
        str(macros),
        f"{area:,.0f}",
        f"{die:,.0f}",
        f"{int(signoff['signal_nets']):,} / {int(signoff['routed_nets']):,}",
        str(drc),
        *[f"{float(signoff[f'{check}_{corner}']):+.1f}"
          for corner in CORNERS for check in ("setup", "hold")],
        f"``make pnr DESIGN={unit} NUM_CORES={cores}"
        + ("``" if variant == "base" else f" FLOW_VARIANT={variant}``"),
    ]


def render(rows):
    header = ["Unit", "Cells", "Macros", "Cell area (um2)", "Die area (um2)", "Nets / routed",
              "DRC", "Setup WC (ps)", "Hold WC (ps)", "Setup BC (ps)", "Hold BC (ps)",
              "Measured by"]
    lines = [START, "", ".. list-table::", "   :header-rows: 1",
             "   :widths: 16 7 5 7 7 11 5 7 7 7 7 26", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}" for cell in row[1:]]
    lines += ["", END]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+",
                        help="module names in table order, each with :variant where the run "
                             "used another FLOW_VARIANT than base")
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "syn")
    parser.add_argument("--cores", type=int, default=2, help="NUM_CORES of the runs")
    parser.add_argument("--print", action="store_true", help="print the table only")
    args = parser.parse_args()

    try:
        rows = [unit_row(args.build, unit, args.cores) for unit in args.units]
    except MissingReport as error:
        sys.exit(f"pnr_table: {error}")
    table = render(rows)

    if args.print:
        print(table)
        return
    text = DOC.read_text()
    if START not in text or END not in text:
        sys.exit(f"pnr_table: {DOC} has no {START} and {END} lines")
    before, _, rest = text.partition(START)
    _, _, after = rest.partition(END)
    DOC.write_text(before + table + after)
    print(f"pnr_table: {len(rows)} units written to {DOC.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
