#!/usr/bin/env python3
"""Compares the units' measured feed-throughs with the chapters' tables.

Run by syn/feedthrough.sh. --lists names a file with one line per unit
module: configuration, module, unit (the module name of the table), and the
file of "ogv_ft" lines that syn/feedthrough.tcl printed for its netlist.
The tables are read from every .rst file under --doc: the line
".. feed-throughs: <unit>" followed by an RST simple table with the columns
input, output, budget (ps) and reason; a row whose input cell is empty
continues the reason of the row above; '*' in a port name matches any text;
a port name may be written as an inline literal (``*.req``).
The single row "none none 0 ..." is the empty list.
Prints each module's paths (as table rows to copy, with the delay measured
at the slow corner; for the whole ogv_top the unit instances that each
pair's worst path passes through, from the list's "via" lines) and its
outputs (driven from a flop, or the latest arrival after the clock edge),
and fails on a path that no row lists, a delay above the
budget of the row that lists it, a unit without a table, a table listed
twice, a malformed table or list, or a list that did not finish.
"""

import argparse
import pathlib
import re
import sys

COLUMNS = ["input", "output", "budget", "reason"]
MARKER = re.compile(r"^\.\. feed-throughs: (\S+)\s*$")


class TableError(Exception):
    pass


def columns_of(border):
    """Column spans of an RST simple-table border line."""
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
    if not spans or border.strip(" =") != "":
        raise TableError("not a table border: " + border)
    return spans


def cells(line, spans):
    """Cell texts of a table line; the last column runs to the end of the line."""
    out = []
    for i, (start, end) in enumerate(spans):
        last = i + 1 == len(spans)
        out.append(line[start:None if last else spans[i + 1][0]].strip())
        if not last and line[end:spans[i + 1][0]].strip():
            raise TableError("text between columns: " + line)
    return out


def literal(text):
    """A port name may be written as an inline literal (``*.req``), so that a
    leading '*' is not read as emphasis."""
    if len(text) > 4 and text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return text


def parse_table(lines, pos, where):
    """The table starting at or after lines[pos]; returns its rows."""
    while pos < len(lines) and not lines[pos].strip():
        pos += 1
    if pos >= len(lines):
        raise TableError(f"{where}: no table after the comment")
    spans = columns_of(lines[pos].rstrip())
    if len(spans) != len(COLUMNS):
        raise TableError(f"{where}: {len(spans)} columns, expected {len(COLUMNS)}")
    header = cells(lines[pos + 1].rstrip(), spans)
    if header != COLUMNS:
        raise TableError(f"{where}: header {header}, expected {COLUMNS}")
    if lines[pos + 2].rstrip() != lines[pos].rstrip():
        raise TableError(f"{where}: no border under the header")
    rows = []
    i = pos + 3
    while True:
        if i >= len(lines):
            raise TableError(f"{where}: table not closed")
        line = lines[i].rstrip()
        if line == lines[pos].rstrip():
            break
        if not line.strip():
            raise TableError(f"{where}: blank line inside the table (line {i + 1})")
        inp, outp, budget, reason = [literal(c) for c in cells(line, spans)]
        if not inp:
            if outp or budget or not rows:
                raise TableError(f"{where}: continuation line {i + 1} outside the reason")
            rows[-1]["reason"] += " " + reason
        else:
            if not (outp and budget and reason):
                raise TableError(f"{where}: incomplete row at line {i + 1}")
            if not re.fullmatch(r"[0-9]+", budget):
                raise TableError(f"{where}: budget {budget!r} is not a number of ps")
            rows.append({"input": inp, "output": outp, "budget": int(budget),
                         "reason": reason, "line": i + 1, "used": False})
        i += 1
    if not rows:
        raise TableError(f"{where}: table without rows")
    if len(rows) == 1 and rows[0]["input"] == "none":
        if rows[0]["output"] != "none" or rows[0]["budget"] != 0:
            raise TableError(f"{where}: the empty list is 'none none 0 <reason>'")
        return []
    for row in rows:
        if row["input"] == "none" or row["output"] == "none":
            raise TableError(f"{where}: 'none' in a list that is not empty")
    return rows


def read_tables(doc):
    tables = {}
    errors = []
    for path in sorted(pathlib.Path(doc).rglob("*.rst")):
        lines = path.read_text(encoding="utf-8").splitlines()
        for n, line in enumerate(lines):
            m = MARKER.match(line)
            if not m:
                continue
            unit = m.group(1)
            where = f"{path.name}:{n + 1} ({unit})"
            if unit in tables:
                errors.append(f"{where}: a second table for {unit}")
                continue
            try:
                tables[unit] = parse_table(lines, n + 1, where)
            except (TableError, IndexError) as exc:
                errors.append(str(exc))
    return tables, errors


def pattern(text):
    return re.compile("^" + ".*".join(re.escape(p) for p in text.split("*")) + "$")


def read_list(path):
    """((inputs, outputs), [(input, output, delay)], outputs, vias) of one
    ogv_ft list; vias maps a pair of ports to the instances of its worst path
    (hierarchical netlists only)."""
    paths = []
    vias = {}
    outputs = []
    ports = None
    done = None
    for line in pathlib.Path(path).read_text(encoding="utf-8").splitlines():
        f = line.split()
        if f[:2] == ["ogv_ft", "ports"] and len(f) == 4:
            ports = (int(f[2]), int(f[3]))
        elif f[:2] == ["ogv_ft", "path"] and len(f) == 5:
            paths.append((f[2], f[3], float(f[4])))
        elif f[:2] == ["ogv_ft", "via"] and len(f) == 5:
            vias[(f[2], f[3])] = f[4]
        elif f[:2] == ["ogv_ft", "output"] and len(f) == 5:
            outputs.append((f[2], f[3], f[4]))
        elif f[:2] == ["ogv_ft", "done"] and len(f) == 3:
            done = int(f[2])
        else:
            raise ValueError(f"{path}: unparsed line: {line}")
    if ports is None or done is None or done != len(paths) or len(outputs) != ports[1]:
        raise ValueError(f"{path}: incomplete list (no port count, outputs or end)")
    pairs = {(p[0], p[1]) for p in paths}
    if any(key not in pairs for key in vias) or (vias and len(vias) != len(pairs)):
        raise ValueError(f"{path}: the via lines do not match the paths")
    return ports, paths, outputs, vias


def collapse(name):
    return re.sub(r"\[[0-9]+\]", "[*]", name)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--doc", required=True)
    ap.add_argument("--lists", required=True)
    args = ap.parse_args()
    tables, errors = read_tables(args.doc)
    fail = list(errors)
    for line in pathlib.Path(args.lists).read_text(encoding="utf-8").splitlines():
        cfg, module, unit, path = line.split()
        tag = f"{cfg} {module}"
        try:
            (n_in, n_out), paths, outputs, vias = read_list(path)
        except (OSError, ValueError) as exc:
            fail.append(f"{tag}: no list: {exc} (log {path}.log)")
            continue
        rows = tables.get(unit)
        print(f"\nfeedthrough: {tag} (table of {unit}): {n_in} input and {n_out} output"
              f" ports, {len(paths)} input-to-output paths")
        if rows is None:
            fail.append(f"{tag}: no feed-through table '.. feed-throughs: {unit}' in doc/")
        width_in = max([len("input")] + [len(p[0]) for p in paths])
        width_out = max([len("output")] + [len(p[1]) for p in paths])
        print(f"  {'input':<{width_in}} {'output':<{width_out}} {'ps':>7}  check")
        for inp, outp, delay in sorted(paths):
            verdict = "no table"
            if rows is not None:
                match = [r for r in rows if pattern(r["input"]).match(inp)
                         and pattern(r["output"]).match(outp)]
                if not match:
                    verdict = "NOT LISTED"
                    fail.append(f"{tag}: {inp} -> {outp} ({delay} ps) not listed")
                else:
                    budget = min(r["budget"] for r in match)
                    for r in match:
                        r["used"] = True
                    if delay > budget:
                        verdict = f"OVER BUDGET {budget}"
                        fail.append(f"{tag}: {inp} -> {outp}: {delay} ps over the budget"
                                    f" of {budget} ps")
                    else:
                        verdict = f"listed, budget {budget}"
            print(f"  {inp:<{width_in}} {outp:<{width_out}} {delay:>7.1f}  {verdict}")
            if (inp, outp) in vias:
                print(f"  {'':<{width_in}} worst path through {vias[(inp, outp)]}")
        # the same with array indices as wildcards, worst delay per row
        merged = {}
        for inp, outp, delay in paths:
            key = (collapse(inp), collapse(outp))
            merged[key] = max(delay, merged.get(key, 0.0))
        if len(merged) < len(paths):
            print("  with indices as wildcards:")
            for (inp, outp), delay in sorted(merged.items()):
                print(f"  {inp:<{width_in}} {outp:<{width_out}} {delay:>7.1f}")
        print("  outputs (latest arrival after the clock edge, slow corner):")
        width = max([len("output")] + [len(o[0]) for o in outputs])
        for name, arrival, kind in outputs:
            if arrival == "none":
                text = "no path from a register (constant, or from inputs only)"
            elif kind == "flop":
                text = f"driven from a flop ({arrival} ps)"
            else:
                text = f"{arrival} ps"
            print(f"  {name:<{width}} {text}")
    for unit, rows in sorted(tables.items()):
        for r in rows or []:
            if not r["used"]:
                print(f"feedthrough: note: {unit}: row {r['input']} -> {r['output']}"
                      f" (line {r['line']}) matches no path of the units checked")
    if fail:
        print("\nfeedthrough: failures:")
        for f in fail:
            print("  " + f)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
