#!/usr/bin/env python3
"""Table of the per-unit synthesis results, one row a unit, from the sta reports."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from sta_check import ReportError, check_corner  # noqa: E402


def main():
    reports = Path(sys.argv[1])
    print("unit\tcells\tregisters\tarea_um2\twns_ps\tfailing\tlevels\tstartpoint\tendpoint"
          "\treg_wns_ps\treg_levels\treg_startpoint\treg_endpoint\thold_wns_ps")
    status = 0
    for unit in sys.argv[2:]:
        try:
            setup, setup_worst, internal, _ = check_corner(reports / unit / "sta", "WC")
            hold, _, _, _ = check_corner(reports / unit / "sta", "BC")
        except ReportError as error:
            print(f"unit_table: {unit}: {error}", file=sys.stderr)
            status = 1
            continue
        top = setup_worst[0]
        register = internal[0] if internal else None
        register_text = (f"{register['slack_ps']:.1f}\t{register['levels']}\t"
                         f"{register['startpoint']}\t{register['endpoint']}"
                         if register else "-\t-\t-\t-")
        print(f"{unit}\t{setup['cells']}\t{setup['registers']}\t{setup['area_um2']:.1f}"
              f"\t{setup['worst_slack_ps']:.1f}\t{setup['failing_endpoints']}\t{top['levels']}"
              f"\t{top['startpoint']}\t{top['endpoint']}\t{register_text}"
              f"\t{hold['worst_slack_ps']:.1f}")
    return status


if __name__ == "__main__":
    sys.exit(main())
