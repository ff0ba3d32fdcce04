#!/usr/bin/env python3
# =============================================================================
# check_schedule.py : cycle re-simulation of the committed schedule tables
# =============================================================================
#
# Reads rtl/gen/sk_sched_pkg.sv as the hardware sees it, checks its graph
# tables against py3gpp's copy of 3GPP TS 38.212 Tables 5.3.2-2 and 5.3.2-3,
# and replays every restricted schedule cycle by cycle to recompute P, T_TAIL
# and the last-write offset W of every active position. Exits 1 if any table
# does not match.

import argparse
import os
import re
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ITERATIONS = 5


# -----------------------------------------------------------------------------
# Package reader
# -----------------------------------------------------------------------------
class Package:
    def __init__(self, paths):
        self.ints = {}
        self.tables = {}
        for path in paths:
            with open(path) as handle:
                self.parse(handle.read())

    def parse(self, text):
        text = re.sub(r"//[^\n]*", "", text)
        for name, value in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*(\d+)\s*;", text):
            self.ints[name] = int(value)
        pattern = r"localparam\s+logic\s*((?:\[[^\]]+\])+)\s*(\w+)\s*=\s*\{(.*?)\}\s*;"
        for ranges, name, body in re.findall(pattern, text, re.S):
            dims = [eval(high, {}, dict(self.ints)) + 1
                    for high in re.findall(r"\[([^:\]]+):0\]", ranges)]
            bits = ""
            for width, base, digits in re.findall(r"(\d+)'([bd])([0-9_]+)", body):
                width = int(width)
                digits = digits.replace("_", "")
                value = int(digits, 2 if base == "b" else 10)
                if value >= 1 << width:
                    raise ValueError(f"{name}: literal {digits} exceeds {width} bits")
                bits += format(value, f"0{width}b")
            self.tables[name] = (dims, bits)

    def get(self, name, *index):
        dims, bits = self.tables[name]
        if len(index) == len(dims):
            width = 1
        else:
            width = dims[-1]
            dims = dims[:-1]
        expected = width
        for d in dims:
            expected *= d
        if len(bits) != expected:
            raise ValueError(f"{name}: {len(bits)} bits, expected {expected}")
        flat = 0
        for i, d in zip(index, dims):
            if not 0 <= i < d:
                raise IndexError(f"{name}{list(index)}")
            flat = flat * d + i
        low = flat * width
        return int(bits[len(bits) - low - width:len(bits) - low], 2)


# -----------------------------------------------------------------------------
# Cycle simulation
# -----------------------------------------------------------------------------
# Schedule entries are (row, column, last_of_row, degree, write_columns,
# position), position being the row's index in the active schedule. Returns
# the end of every iteration and, per iteration, the offset of each position's
# last write from that iteration's start, or None as soon as an iteration
# deviates from the first one.
def replay(schedule, t_start, period, write_delay, iterations):
    reads = [(k, entry) for k in range(iterations) for entry in schedule]
    busy = set()
    writes = {}
    pending = {}
    previous = None
    pointer = 0
    cycle = 0
    timelines = [[] for _ in range(iterations)]
    read_cycles = [[] for _ in range(iterations)]
    ends = [None] * iterations
    row_ends = [{} for _ in range(iterations)]
    states = []
    last_write_cycle = None
    last_write_iteration = -1
    horizon = t_start + (iterations + 2) * (period + 64 * len(schedule))

    while (pointer < len(reads) or writes) and cycle < horizon:
        if pointer < len(reads):
            k, (row, column, last, degree, write_columns, position) = reads[pointer]
            start = t_start + k * period
            first = pointer % len(schedule) == 0
            if first:
                state = (frozenset((c, w - start) for c, w in pending.items()),
                         None if previous is None else (previous[0] - start, previous[1]))
                if cycle >= start:
                    states.append(state)
            ready = column not in busy
            if first and cycle < start:
                ready = False
            if last and previous is not None and cycle < previous[0] + previous[1]:
                ready = False
            if ready:
                if first and cycle != start:
                    return None
                busy.add(column)
                timelines[k].append(("r", column, cycle - start))
                read_cycles[k].append(cycle - start)
                if last:
                    for index, written in enumerate(write_columns):
                        at = cycle + write_delay + index
                        if at in writes:
                            raise AssertionError("two writes in one cycle")
                        writes[at] = (k, position, written)
                        pending[written] = at
                    previous = (cycle, degree)
                pointer += 1
                done = len(read_cycles[k]) - 1
                if k > 0 and read_cycles[k][done] != read_cycles[0][done]:
                    return None

        if cycle in writes:
            k, position, column = writes.pop(cycle)
            busy.discard(column)
            pending.pop(column, None)
            if k < last_write_iteration:
                raise AssertionError("write order crosses an iteration boundary")
            last_write_iteration = k
            last_write_cycle = cycle
            ends[k] = cycle + 1
            row_ends[k][position] = cycle - t_start - k * period
            timelines[k].append(("w", column, cycle - t_start - k * period))
        cycle += 1

    if pointer < len(reads) or writes:
        raise AssertionError("schedule did not drain")
    for k in range(1, iterations):
        if timelines[k] != timelines[0]:
            return None
    if len(set(states[1:])) > 1:
        return None
    return ends, row_ends


def restricted_schedule(package, bg, active):
    schedule = []
    rows = package.get("BG_ROWS", bg)
    position = 0
    for slot_position in range(rows):
        row = package.get("ROW_ORDER", bg, slot_position)
        if row >= active:
            continue
        base = package.get("ROW_SLOT", bg, row)
        degree = package.get("ROW_DEG", bg, row)
        columns = [package.get("SLOT_COL", bg, base + i) for i in range(degree)]
        write_columns = [columns[package.get("SLOT_WRITE_POS", bg, base + i)]
                         for i in range(degree)]
        for i, column in enumerate(columns):
            schedule.append((row, column, i == degree - 1, degree, write_columns, position))
        position += 1
    return schedule


def timing(package, bg, active, failures):
    name = f"BG{bg + 1} R={active}"
    t_start = package.ints["T_START"]
    write_delay = package.ints["WRITE_DELAY"]
    schedule = restricted_schedule(package, bg, active)

    # The reads of one iteration bound the period from below.
    period = len(schedule)
    while True:
        result = replay(schedule, t_start, period, write_delay, ITERATIONS)
        if result is not None:
            break
        period += 1
    ends, row_ends = result
    tail = ends[0] - t_start - period
    for k, end in enumerate(ends, start=1):
        if end != t_start + k * period + tail:
            raise AssertionError(f"{name}: end of iteration {k} off formula")

    # W from the first iteration, then every later one against it
    offsets = [row_ends[0].get(b) for b in range(active)]
    expect(None not in offsets, f"{name}: a position without writes", failures)
    for k in range(1, ITERATIONS):
        expect([row_ends[k].get(b) for b in range(active)] == offsets,
               f"{name}: W of iteration {k + 1} differs from iteration 1", failures)
    expect(offsets[-1] == period + tail - 1,
           f"{name}: W of position {active - 1} is {offsets[-1]}, "
           f"P + T_TAIL - 1 is {period + tail - 1}", failures)
    return period, tail, offsets


def check_offsets(package, bg, active, offsets, failures):
    name = f"BG{bg + 1} R={active}"
    table = [package.get("W_LAST", bg, active, b) for b in range(package.ints["NROW_MAX"])]
    expect(table[:active] == offsets,
           f"{name}: simulated W {offsets}, table {table[:active]}", failures)
    expect(not any(table[active:]), f"{name}: W_LAST not zero from position {active}", failures)


def check_offsets_unused(package, bg, rows_count, failures):
    for active in list(range(4)) + list(range(rows_count + 1, package.ints["ROW_INDEX"])):
        row = [package.get("W_LAST", bg, active, b) for b in range(package.ints["NROW_MAX"])]
        expect(not any(row), f"BG{bg + 1} W_LAST[{active}] not zero", failures)


# -----------------------------------------------------------------------------
# Structural checks
# -----------------------------------------------------------------------------
def expect(condition, message, failures):
    if not condition:
        failures.append(message)


def check_graph(package, bg, failures):
    name = f"BG{bg + 1}"
    matrices = [np.asarray(_load_basegraph(s, bg + 1)).astype(int) for s in range(8)]
    rows_count, cols_count = matrices[0].shape
    rows = [[c for c in range(cols_count) if matrices[0][r, c] >= 0] for r in range(rows_count)]
    edges = [(r, c) for r in range(rows_count) for c in rows[r]]

    expect(package.get("BG_ROWS", bg) == rows_count, f"{name} BG_ROWS", failures)
    expect(package.get("BG_COLS", bg) == cols_count, f"{name} BG_COLS", failures)
    expect(package.get("BG_EDGES", bg) == len(edges), f"{name} BG_EDGES", failures)
    expect(package.get("KB", bg) == cols_count - rows_count, f"{name} KB", failures)

    order = [package.get("ROW_ORDER", bg, p) for p in range(rows_count)]
    expect(sorted(order) == list(range(rows_count)), f"{name} ROW_ORDER not a permutation",
           failures)

    slot = 0
    for position, row in enumerate(order):
        degree = package.get("ROW_DEG", bg, row)
        expect(degree == len(rows[row]), f"{name} ROW_DEG[{row}]", failures)
        first_edge = package.get("ROW_FIRST_EDGE", bg, row)
        expect(first_edge == edges.index((row, rows[row][0])),
               f"{name} ROW_FIRST_EDGE[{row}]", failures)
        expect(package.get("ROW_SLOT", bg, row) == slot, f"{name} ROW_SLOT[{row}]", failures)
        columns = []
        write_positions = []
        for i in range(degree):
            s = slot + i
            column = package.get("SLOT_COL", bg, s)
            edge = package.get("SLOT_EDGE", bg, s)
            columns.append(column)
            write_positions.append(package.get("SLOT_WRITE_POS", bg, s))
            expect(edge < len(edges) and edges[edge] == (row, column),
                   f"{name} SLOT_EDGE[{s}]", failures)
            expect(package.get("SLOT_ROW", bg, s) == row, f"{name} SLOT_ROW[{s}]", failures)
            expect(package.get("SLOT_POS", bg, s) == i, f"{name} SLOT_POS[{s}]", failures)
            expect(package.get("SLOT_FIRST", bg, s) == int(i == 0),
                   f"{name} SLOT_FIRST[{s}]", failures)
            expect(package.get("SLOT_LAST", bg, s) == int(i == degree - 1),
                   f"{name} SLOT_LAST[{s}]", failures)
            expect(package.get("EDGE_COL", bg, edge) == column, f"{name} EDGE_COL[{edge}]",
                   failures)
            expect(package.get("EDGE_READ_POS", bg, edge) == i,
                   f"{name} EDGE_READ_POS[{edge}]", failures)
        expect(sorted(columns) == rows[row], f"{name} row {row} columns", failures)
        expect(sorted(write_positions) == list(range(degree)),
               f"{name} row {row} write order not a permutation", failures)
        slot += degree

    for set_index, matrix in enumerate(matrices):
        for edge, (row, column) in enumerate(edges):
            if package.get("EDGE_SHIFT", bg, set_index, edge) != matrix[row, column]:
                failures.append(f"{name} EDGE_SHIFT[{set_index}][{edge}]")
                break

    end_pos = package.ints["END_POS"]
    for active in range(4, rows_count + 1):
        live = [p for p in range(rows_count) if order[p] < active]
        expect(package.get("FIRST_POS", bg, active) == live[0],
               f"{name} FIRST_POS[{active}]", failures)
        for k, p in enumerate(live):
            following = live[k + 1] if k + 1 < len(live) else end_pos
            expect(package.get("NEXT_POS", bg, active, p) == following,
                   f"{name} NEXT_POS[{active}][{p}]", failures)
    return rows_count


def check_lifting_sizes(package, failures):
    sizes = sorted((a << j, s, a, j) for s, a in enumerate([2, 3, 5, 7, 9, 11, 13, 15])
                   for j in range(9) if a << j <= 384)
    expect(len(sizes) == package.ints["NUM_ZC"] == 51, "NUM_ZC", failures)
    for i, (zc, set_index, a, j) in enumerate(sizes):
        got = tuple(package.get(n, i) for n in ("ZC_LIST", "ZC_SET", "ZC_A", "ZC_J"))
        expect(got == (zc, set_index, a, j), f"ZC entry {i}", failures)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Check sk_sched_pkg.sv")
    parser.add_argument("--package", default=os.path.join(REPO, "rtl", "gen", "sk_sched_pkg.sv"))
    parser.add_argument("--shared", default=os.path.join(REPO, "rtl", "sk_pkg.sv"))
    parser.add_argument("-v", "--verbose", action="store_true")
    args = parser.parse_args()

    package = Package([args.shared, args.package])
    failures = []
    check_lifting_sizes(package, failures)
    for bg in range(2):
        rows_count = check_graph(package, bg, failures)
        check_offsets_unused(package, bg, rows_count, failures)
        for active in range(4, rows_count + 1):
            period, tail, offsets = timing(package, bg, active, failures)
            table = (package.get("P_TABLE", bg, active), package.get("T_TAIL_TABLE", bg, active))
            if args.verbose:
                print(f"BG{bg + 1} R={active:2d} P={period} T_TAIL={tail} W={offsets}")
            expect((period, tail) == table,
                   f"BG{bg + 1} R={active}: simulated P={period} T_TAIL={tail}, "
                   f"table {table[0]} {table[1]}", failures)
            check_offsets(package, bg, active, offsets, failures)

    for failure in failures:
        print("FAIL", failure)
    if failures:
        return 1
    print("schedule tables match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
