#!/usr/bin/env python3
# =============================================================================
# gen_tables.py : base-graph and decode schedule table generator
# =============================================================================
#
# The base graphs are 3GPP TS 38.212 Tables 5.3.2-2 (BG1) and 5.3.2-3 (BG2),
# read through py3gpp. The lifting sizes are 3GPP TS 38.212 Table 5.3.2-1.
# The schedule search is seeded and runs a fixed number of steps, so the output
# is reproducible. It takes a few minutes, so its output is committed and only
# the independent checker (scripts/check_schedule.py) runs in the test flow.

import argparse
import math
import multiprocessing
import os
import random
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

# -----------------------------------------------------------------------------
# Pipeline constants
# -----------------------------------------------------------------------------
T_START = 8
WRITE_DELAY = 8
LOOP_DEPTH = WRITE_DELAY + 1
ROWS_MIN = 4
NUM_SETS = 8
ZC_LIMIT = 384
SET_BASES = [2, 3, 5, 7, 9, 11, 13, 15]

GRAPHS = (1, 2)
KB = {1: 22, 2: 10}

SEED = {1: 20261, 2: 20262}
STEPS = {1: 40000, 2: 40000}

NEVER = -(10 ** 9)
END_POS = 63

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFAULT_OUT = os.path.join(REPO, "rtl", "gen", "sk_sched_pkg.sv")


# -----------------------------------------------------------------------------
# Base graphs and lifting sizes
# -----------------------------------------------------------------------------
def base_matrix(bg, set_index):
    return np.asarray(_load_basegraph(set_index, bg)).astype(int)


def graph_rows(bg):
    matrix = base_matrix(bg, 0)
    return [[c for c in range(matrix.shape[1]) if matrix[r, c] >= 0]
            for r in range(matrix.shape[0])]


def lifting_sizes():
    sizes = []
    for set_index, a in enumerate(SET_BASES):
        j = 0
        while a << j <= ZC_LIMIT:
            sizes.append((a << j, set_index, a, j))
            j += 1
    sizes.sort()
    return sizes


# -----------------------------------------------------------------------------
# Timing model
# -----------------------------------------------------------------------------
# One iteration from an empty pipeline, then the smallest period at which
# the next iteration can replay it unchanged. Reads are in order, one a cycle,
# a column waits for the write of its previous read, and a row's last read
# waits until the previous row's write window has passed. Also returns the
# offset of each schedule position's last write from the iteration start.
def iteration_timeline(order, read, write):
    last_write = {}
    first_read = {}
    row_end = []
    cycle = 0
    previous = None
    first_last_read = None
    for row in order:
        columns = read[row]
        degree = len(columns)
        for position, column in enumerate(columns):
            cycle = max(cycle, last_write.get(column, NEVER) + 1)
            if position == degree - 1 and previous is not None:
                cycle = max(cycle, previous[0] + previous[1])
            first_read.setdefault(column, cycle)
            last_read = cycle
            cycle += 1
        if first_last_read is None:
            first_last_read = last_read
        for index, column in enumerate(write[row]):
            last_write[column] = last_read + WRITE_DELAY + index
        row_end.append(last_read + WRITE_DELAY + degree - 1)
        previous = (last_read, degree)

    period = max(cycle, previous[0] + previous[1] - first_last_read)
    for column, written in last_write.items():
        period = max(period, written + 1 - first_read[column])
    tail = previous[0] + WRITE_DELAY + previous[1] - period
    return period, tail, row_end


def iteration_period(order, read, write):
    period, tail, _ = iteration_timeline(order, read, write)
    return period, tail


# Greedy steady state: each row reads its columns in the order they become
# free, which gives the earliest last read for the writes already placed.
def greedy_reads(order, rows, write, iterations):
    last_write = {}
    cycle = 0
    previous = None
    read = {}
    read_cycles = []
    for _ in range(iterations):
        cycles = {}
        for row in order:
            columns = sorted(rows[row], key=lambda c: (last_write.get(c, NEVER), c))
            degree = len(columns)
            for position, column in enumerate(columns):
                cycle = max(cycle, last_write.get(column, NEVER) + 1)
                if position == degree - 1 and previous is not None:
                    cycle = max(cycle, previous[0] + previous[1])
                cycles[(row, column)] = cycle
                last_read = cycle
                cycle += 1
            for index, column in enumerate(write[row]):
                last_write[column] = last_read + WRITE_DELAY + index
            previous = (last_read, degree)
            read[row] = columns
        read_cycles.append(cycles)
    return read, read_cycles


# Write orders are earliest-deadline-first on the next read of each column,
# first by slot distance, then refined twice from simulated read cycles.
def derive_orders(order, rows, column_weight):
    count = len(order)
    degree = [len(rows[r]) for r in order]
    start = [0] * count
    for p in range(1, count):
        start[p] = start[p - 1] + degree[p - 1]
    total = start[-1] + degree[-1]

    positions = {}
    for p, row in enumerate(order):
        for column in rows[row]:
            positions.setdefault(column, []).append(p)

    next_reader = {}
    write = {}
    for p, row in enumerate(order):
        keys = []
        for column in rows[row]:
            later = [q for q in positions[column] if q > p]
            if later:
                q = later[0]
                distance = start[q] - start[p] - degree[p]
                wrap = 0
            else:
                q = positions[column][0]
                distance = total - start[p] - degree[p] + start[q]
                wrap = 1
            next_reader[(row, column)] = (order[q], wrap)
            keys.append((distance, -column_weight[column], column))
        keys.sort()
        write[row] = [k[2] for k in keys]

    read, read_cycles = greedy_reads(order, rows, write, 3)
    best = (iteration_period(order, read, write), read, write)
    for _ in range(2):
        refined = {}
        for row in order:
            keys = []
            for column in rows[row]:
                reader, wrap = next_reader[(row, column)]
                deadline = (read_cycles[1 + wrap][(reader, column)]
                            - read_cycles[1][(row, column)])
                keys.append((deadline, -column_weight[column], column))
            keys.sort()
            refined[row] = [k[2] for k in keys]
        write = refined
        read, read_cycles = greedy_reads(order, rows, write, 3)
        timing = iteration_period(order, read, write)
        if timing < best[0]:
            best = (timing, read, write)
    return best


# -----------------------------------------------------------------------------
# Row order search
# -----------------------------------------------------------------------------
def search(job):
    bg, steps = job
    rows = graph_rows(bg)
    column_weight = [0] * (max(max(r) for r in rows) + 1)
    for row in rows:
        for column in row:
            column_weight[column] += 1

    rng = random.Random(SEED[bg])
    current = list(range(len(rows)))
    current_cost = derive_orders(current, rows, column_weight)[0][0]
    best_cost, best_order = current_cost, current[:]
    temperature_start, temperature_end = 3.0, 0.2

    for step in range(steps):
        temperature = temperature_start * (temperature_end / temperature_start) ** (step / steps)
        candidate = current[:]
        i = rng.randrange(len(candidate))
        j = rng.randrange(len(candidate))
        if rng.random() < 0.5:
            candidate[i], candidate[j] = candidate[j], candidate[i]
        else:
            candidate.insert(j, candidate.pop(i))
        cost = derive_orders(candidate, rows, column_weight)[0][0]
        if cost <= current_cost or rng.random() < math.exp((current_cost - cost) / temperature):
            current, current_cost = candidate, cost
            if cost < best_cost:
                best_cost, best_order = cost, candidate[:]

    (period, tail), read, write = derive_orders(best_order, rows, column_weight)
    return build_schedule(bg, rows, best_order, read, write)


def build_schedule(bg, rows, order, read, write):
    first_edge = []
    edge = 0
    for row in rows:
        first_edge.append(edge)
        edge += len(row)

    timing = {}
    row_end = {}
    for active in range(ROWS_MIN, len(rows) + 1):
        restricted = [r for r in order if r < active]
        period, tail, row_end[active] = iteration_timeline(restricted, read, write)
        timing[active] = (period, tail)

    return {
        "bg": bg,
        "rows": rows,
        "order": order,
        "read": {r: read[r] for r in range(len(rows))},
        "write": {r: [read[r].index(c) for c in write[r]] for r in range(len(rows))},
        "first_edge": first_edge,
        "timing": timing,
        "row_end": row_end,
    }


# -----------------------------------------------------------------------------
# Package writer
# -----------------------------------------------------------------------------
def literal(width, value):
    return f"{width}'d{value}"


# Packed literals list the highest index first.
def vector(width, values, indent, per_line=12):
    items = [literal(width, v) for v in reversed(values)]
    size = max(len(i) for i in items)
    lines = []
    for k in range(0, len(items), per_line):
        lines.append(" " * indent + ", ".join(i.rjust(size) for i in items[k:k + per_line]))
    return ",\n".join(lines)


def bits(values):
    return f"{len(values)}'b" + "".join(str(v) for v in reversed(values))


def declare(out, name, dims, width, groups):
    dim_text = "".join(f"[{d}-1:0]" for d in dims)
    out.append(f"  localparam logic {dim_text}[{width}-1:0] {name} = {{")
    out.append(",\n".join(reversed(groups)))
    out.append("  };")
    out.append("")


def declare_flags(out, name, dims, groups):
    dim_text = "".join(f"[{d}-1:0]" for d in dims)
    out.append(f"  localparam logic {dim_text} {name} = {{")
    out.append(",\n".join("    " + g for g in reversed(groups)))
    out.append("  };")
    out.append("")


def pad(values, size):
    return list(values) + [0] * (size - len(values))


def ruled(out, title):
    out.append("  // " + "-" * 75)
    out.append(f"  // {title}")
    out.append("  // " + "-" * 75)


def emit_package(schedules, path):
    sizes = lifting_sizes()
    max_rows = max(len(s["rows"]) for s in schedules)
    max_edges = max(sum(len(r) for r in s["rows"]) for s in schedules)
    row_index = max_rows + 1

    per_graph = {}
    for s in schedules:
        bg = s["bg"]
        rows = s["rows"]
        order = s["order"]
        slot_col, slot_edge, slot_row, slot_pos = [], [], [], []
        slot_first, slot_last, slot_write = [], [], []
        row_slot = [0] * len(rows)
        edge_col = [0] * max_edges
        edge_pos = [0] * max_edges
        for row in order:
            row_slot[row] = len(slot_col)
            columns = rows[row]
            for position, column in enumerate(s["read"][row]):
                edge = s["first_edge"][row] + columns.index(column)
                slot_col.append(column)
                slot_edge.append(edge)
                slot_row.append(row)
                slot_pos.append(position)
                slot_first.append(int(position == 0))
                slot_last.append(int(position == len(columns) - 1))
                slot_write.append(s["write"][row][position])
                edge_col[edge] = column
                edge_pos[edge] = position

        shifts = []
        for set_index in range(NUM_SETS):
            matrix = base_matrix(bg, set_index)
            shifts.append(pad([int(matrix[r, c]) for r in range(len(rows)) for c in rows[r]],
                              max_edges))

        next_pos = []
        first_pos = []
        for active in range(row_index):
            live = [p for p, r in enumerate(order) if r < active]
            first_pos.append(live[0] if active >= ROWS_MIN and live else 0)
            table = [0] * max_rows
            if active >= ROWS_MIN and active <= len(rows):
                for k, p in enumerate(live):
                    table[p] = live[k + 1] if k + 1 < len(live) else END_POS
            next_pos.append(table)

        period = [0] * row_index
        tail = [0] * row_index
        row_end = [[0] * max_rows for _ in range(row_index)]
        for active, (p, t) in s["timing"].items():
            period[active] = p
            tail[active] = t
            row_end[active] = pad(s["row_end"][active], max_rows)

        per_graph[bg] = {
            "rows": len(rows),
            "cols": max(max(r) for r in rows) + 1,
            "edges": sum(len(r) for r in rows),
            "row_order": pad(order, max_rows),
            "row_deg": pad([len(r) for r in rows], max_rows),
            "row_first_edge": pad(s["first_edge"], max_rows),
            "row_slot": pad(row_slot, max_rows),
            "slot_col": pad(slot_col, max_edges),
            "slot_edge": pad(slot_edge, max_edges),
            "slot_row": pad(slot_row, max_edges),
            "slot_pos": pad(slot_pos, max_edges),
            "slot_write_pos": pad(slot_write, max_edges),
            "slot_first": pad(slot_first, max_edges),
            "slot_last": pad(slot_last, max_edges),
            "edge_col": edge_col,
            "edge_read_pos": edge_pos,
            "shift": shifts,
            "next_pos": next_pos,
            "first_pos": first_pos,
            "period": period,
            "tail": tail,
            "row_end": row_end,
        }

    g = [per_graph[bg] for bg in GRAPHS]
    out = []
    rule = "// " + "=" * 77
    out += [
        rule,
        "// sk_sched_pkg.sv : base graphs and decode schedule constants",
        rule,
        "// Generated by scripts/gen_tables.py. Do not edit.",
        "// Base graphs from 3GPP TS 38.212 Tables 5.3.2-2 and 5.3.2-3, lifting",
        "// sizes from Table 5.3.2-1.",
        "//",
        "// Every table is a packed constant indexed [bg] first (0 = BG1, 1 = BG2),",
        "// and its literal lists the highest index first. SLOT_* hold the full",
        "// schedule of a graph, one entry per read, rows in ROW_ORDER and each row in",
        "// its read order from ROW_SLOT[row]. Write i of a row goes to the slot",
        "// ROW_SLOT[row] + SLOT_WRITE_POS[bg][ROW_SLOT[row] + i]. Rows >= R are",
        "// skipped: NEXT_POS[bg][R][pos] is the next active schedule position, or",
        "// END_POS after the last one. Tables indexed by R are zero outside",
        "// ROWS_MIN..BG_ROWS[bg]. W_LAST[bg][R][b] is indexed by the position b",
        "// in the active schedule (0 to R - 1, rows >= R left out), not by the",
        "// ROW_ORDER position, and is zero from b = R on.",
        "",
        "package sk_sched_pkg;",
        "",
        "  import sk_pkg::*;",
        "",
    ]

    ruled(out, "Dimensions")
    dims = [
        ("NUM_BG", 2),
        ("NUM_SETS", NUM_SETS),
        ("NUM_ZC", len(sizes)),
        ("EDGES_MAX", max_edges),
        ("ROW_INDEX", row_index),
        ("SLOT_W", 9),
        ("SHIFT_W", 9),
        ("ZC_A_W", 4),
        ("ZC_J_W", 3),
        ("CYCLE_W", 10),
    ]
    for name, value in dims:
        out.append(f"  localparam int {name.ljust(9)} = {value};")
    out.append("")

    ruled(out, "Pipeline timing")
    for name, value in [("T_START", T_START), ("WRITE_DELAY", WRITE_DELAY),
                        ("LOOP_DEPTH", LOOP_DEPTH), ("END_POS", END_POS)]:
        out.append(f"  localparam int {name.ljust(11)} = {value};")
    out.append("")

    ruled(out, "Graph geometry")
    for name, key, width, bit_width in [("BG_ROWS", "rows", "ROW_W", 6),
                                        ("BG_COLS", "cols", "COL_W", 7),
                                        ("BG_EDGES", "edges", "EDGE_W", 9)]:
        out.append(f"  localparam logic [NUM_BG-1:0][{width}-1:0] {name.ljust(8)} = "
                   f"{{{literal(bit_width, g[1][key])}, {literal(bit_width, g[0][key])}}};")
    out.append(f"  localparam logic [NUM_BG-1:0][COL_W-1:0] {'KB'.ljust(8)} = "
               f"{{{literal(7, KB[2])}, {literal(7, KB[1])}}};")
    out.append("")

    def per_bg(name, key, width, bit_width, size):
        declare(out, name, ["NUM_BG", size], width,
                [vector(bit_width, graph[key], 4) for graph in g])

    ruled(out, "Rows")
    per_bg("ROW_ORDER", "row_order", "ROW_W", 6, "NROW_MAX")
    per_bg("ROW_DEG", "row_deg", "DEG_W", 5, "NROW_MAX")
    per_bg("ROW_FIRST_EDGE", "row_first_edge", "EDGE_W", 9, "NROW_MAX")
    per_bg("ROW_SLOT", "row_slot", "SLOT_W", 9, "NROW_MAX")

    ruled(out, "Schedule slots")
    per_bg("SLOT_COL", "slot_col", "COL_W", 7, "EDGES_MAX")
    per_bg("SLOT_EDGE", "slot_edge", "EDGE_W", 9, "EDGES_MAX")
    per_bg("SLOT_ROW", "slot_row", "ROW_W", 6, "EDGES_MAX")
    per_bg("SLOT_POS", "slot_pos", "IDX_W", 5, "EDGES_MAX")
    per_bg("SLOT_WRITE_POS", "slot_write_pos", "IDX_W", 5, "EDGES_MAX")
    declare_flags(out, "SLOT_FIRST", ["NUM_BG", "EDGES_MAX"], [bits(graph["slot_first"]) for graph in g])
    declare_flags(out, "SLOT_LAST", ["NUM_BG", "EDGES_MAX"], [bits(graph["slot_last"]) for graph in g])

    ruled(out, "Edges")
    per_bg("EDGE_COL", "edge_col", "COL_W", 7, "EDGES_MAX")
    per_bg("EDGE_READ_POS", "edge_read_pos", "IDX_W", 5, "EDGES_MAX")
    declare(out, "EDGE_SHIFT", ["NUM_BG", "NUM_SETS", "EDGES_MAX"], "SHIFT_W",
            ["    {\n" + ",\n".join(reversed([vector(9, values, 6) for values in graph["shift"]]))
             + "\n    }" for graph in g])

    ruled(out, "Active rows")
    declare(out, "NEXT_POS", ["NUM_BG", "ROW_INDEX", "NROW_MAX"], "ROW_W",
            ["    {\n" + ",\n".join(reversed([vector(6, table, 6, 23) for table in graph["next_pos"]]))
             + "\n    }" for graph in g])
    per_bg("FIRST_POS", "first_pos", "ROW_W", 6, "ROW_INDEX")

    ruled(out, "Iteration period and tail")
    per_bg("P_TABLE", "period", "CYCLE_W", 10, "ROW_INDEX")
    per_bg("T_TAIL_TABLE", "tail", "CYCLE_W", 10, "ROW_INDEX")

    ruled(out, "Last write of each active position")
    declare(out, "W_LAST", ["NUM_BG", "ROW_INDEX", "NROW_MAX"], "CYCLE_W",
            ["    {\n" + ",\n".join(reversed([vector(10, table, 6, 16) for table in graph["row_end"]]))
             + "\n    }" for graph in g])

    ruled(out, "Lifting sizes")
    for name, index, width, bit_width in [("ZC_LIST", 0, "ZC_W", 9), ("ZC_SET", 1, "SET_W", 3),
                                          ("ZC_A", 2, "ZC_A_W", 4), ("ZC_J", 3, "ZC_J_W", 3)]:
        out.append(f"  localparam logic [NUM_ZC-1:0][{width}-1:0] {name} = {{")
        out.append(vector(bit_width, [s[index] for s in sizes], 4, 13))
        out.append("  };")
        out.append("")

    out.append("endpackage")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def print_tables(schedules):
    for s in schedules:
        print(f"BG{s['bg']}  row order {s['order']}")
        print("   R     P  T_TAIL")
        for active, (period, tail) in sorted(s["timing"].items()):
            print(f"  {active:2d}  {period:4d}  {tail:6d}")
    for s in schedules:
        print(f"BG{s['bg']}  last-write offset W of each active position")
        for active, ends in sorted(s["row_end"].items()):
            print(f"  {active:2d}  " + " ".join(f"{w:3d}" for w in ends))


def main():
    parser = argparse.ArgumentParser(description="Generate sk_sched_pkg.sv")
    parser.add_argument("-o", "--output", default=DEFAULT_OUT)
    parser.add_argument("--steps", type=int, default=None, help="search steps per graph")
    args = parser.parse_args()

    jobs = [(bg, args.steps if args.steps is not None else STEPS[bg]) for bg in GRAPHS]
    with multiprocessing.Pool(len(GRAPHS)) as pool:
        schedules = pool.map(search, jobs)
    print_tables(schedules)
    emit_package(schedules, args.output)

    full = schedules[0]["timing"][len(schedules[0]["rows"])][0]
    if full > 363:
        print(f"P(BG1, 46) = {full} exceeds the 363-cycle budget", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
