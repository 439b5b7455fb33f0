#!/usr/bin/env python3

import pathlib
import re
import sys


def read_summary(folder):
    values = {}
    path = folder / "summary.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            key, _, value = line.partition(" ")
            values[key] = value
    return values


def read_log(folder):
    notes = {"errors": []}
    path = folder / "synth.log"
    if not path.exists():
        notes["errors"].append("no log")
        return notes
    for line in path.read_text(errors="replace").splitlines():
        spare = re.search(r"\[FLOW-041\].*would have some (\d+) ps to spare", line)
        if spare:
            notes["speed_spare"] = spare.group(1)
        if "[FLOW-042]" in line:
            notes["out_of_reach"] = line.split("] ", 1)[-1]
        if line.startswith(("ERROR", "synth.tcl:", "synthesis:")):
            notes["errors"].append(line.strip())
    return notes


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py OUT_FILE RUN_FOLDER..")
    out_path = pathlib.Path(sys.argv[1])
    rows = []
    details = []
    for name in sys.argv[2:]:
        folder = pathlib.Path(name)
        summary = read_summary(folder)
        notes = read_log(folder)
        status_path = folder / "status"
        status = status_path.read_text().strip() if status_path.exists() else "not run"
        verdict = "pass" if status == "0" else "FAIL"
        rows.append(
            [
                summary.get("top", folder.name),
                verdict,
                summary.get("cells", "-"),
                summary.get("registers", "-"),
                summary.get("area_um2", "-"),
                summary.get("estimate_period_ps", "-"),
                summary.get("estimate_slack_ps", "-"),
                summary.get("check_slack_ps", "-"),
                notes.get("speed_spare", "-"),
            ]
        )
        details.append(f"{summary.get('top', folder.name)}:")
        if "estimate_path_from" in summary:
            details.append(
                "  estimate path {} -> {}, {} cells, slack {} ps".format(
                    summary["estimate_path_from"],
                    summary["estimate_path_to"],
                    summary["estimate_path_depth"],
                    summary["estimate_slack_ps"],
                )
            )
            details.append(
                "  pre-repair path {} -> {}, {} cells, slack {} ps".format(
                    summary["check_path_from"],
                    summary["check_path_to"],
                    summary["check_path_depth"],
                    summary["check_slack_ps"],
                )
            )
        if "out_of_reach" in notes:
            details.append("  " + notes["out_of_reach"])
        for error in notes["errors"][:5]:
            details.append("  " + error)

    header = ["top", "result", "cells", "registers", "area um2",
              "period ps", "slack ps", "pre-repair ps", "speed spare ps"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    text = "\n".join(lines + [""] + details) + "\n"
    out_path.write_text(text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
