#!/usr/bin/env python3
"""Write the BG2 layer schedule package for the LDPC engine.

The base graph (columns and V(iLS) shift values of every circulant) is read from
py3gpp's copy of the NR base graph 2 table. The layer order, the read order within
each layer and the write-back order are a design choice and are listed below; the
script checks them against the base graph before it writes anything.

Usage: gen_bg2_schedule.py [output.sv]
       gen_bg2_schedule.py --search STEPS SEED   (prints an improved SCHEDULE)
"""

import math
import random
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

ROWS = 42
COLUMNS = 52
LIFTING_SETS = 8
OUTPUT = "rtl/ldpc/pbd_ldpc_schedule_pkg.sv"

# Pipeline constants of the engine, used only by the cycle model
STATE_SLOTS = 4
MIN_TO_WRITEBACK = 4
Q_WRITE_TO_READ = 6
ITERATION_GAP = 1


def load_base_graph():
    """Return the column sets and the shift values (-1 for no circulant) per iLS."""
    shifts = np.stack([_load_basegraph(ils, 2) for ils in range(LIFTING_SETS)])
    assert shifts.shape == (LIFTING_SETS, ROWS, COLUMNS)
    columns = [sorted(int(c) for c in np.nonzero(shifts[0, r] >= 0)[0]) for r in range(ROWS)]
    return shifts.astype(int), columns


def check_schedule(columns):
    rows_seen = sorted(row for row, _, _ in SCHEDULE)
    assert rows_seen == list(range(ROWS)), "every row must appear once"
    for row, read_order, writeback in SCHEDULE:
        assert sorted(read_order) == columns[row], f"row {row}: columns differ from BG2"
        assert sorted(writeback) == list(range(len(read_order))), f"row {row}: bad write-back order"


def cycle_model(rows, iterations):
    """Count issue cycles of the engine's pipeline for the first `rows` rows."""
    layers = [entry for entry in SCHEDULE if entry[0] < rows]
    last_issue = -1
    writeback = -10
    column_ready = {}
    slot_free = []
    for iteration in range(iterations):
        for index, (_, read_order, order) in enumerate(layers):
            start = last_issue + 1
            if len(slot_free) >= STATE_SLOTS:
                start = max(start, slot_free[-STATE_SLOTS] + 1)
            issue = []
            for column in read_order:
                earliest = start if not issue else issue[-1] + 1
                issue.append(max(earliest, column_ready.get(column, -10) + 1))
            last_issue = issue[-1]
            for step, position in enumerate(order):
                cycle = max(writeback + 1, last_issue + MIN_TO_WRITEBACK, issue[position] + Q_WRITE_TO_READ)
                if step == 0 and index == 0 and iteration > 0:
                    cycle = max(cycle, writeback + 1 + ITERATION_GAP)
                writeback = cycle
                column_ready[read_order[position]] = cycle
            slot_free.append(writeback)
    return last_issue + 1


def search(steps, seed):
    """Improve SCHEDULE by simulated annealing on the 4-iteration cycle count."""
    rng = random.Random(seed)

    def cost(schedule):
        global SCHEDULE
        SCHEDULE = schedule
        return cycle_model(ROWS, 4)

    current = [(row, list(order), list(writeback)) for row, order, writeback in SCHEDULE]
    current_cost = cost(current)
    best, best_cost = current, current_cost
    temperature = 2.0
    for step in range(steps):
        trial = [(row, list(order), list(writeback)) for row, order, writeback in current]
        move = rng.random()
        if move < 0.4:
            first, second = rng.sample(range(ROWS), 2)
            trial[first], trial[second] = trial[second], trial[first]
        elif move < 0.7:
            _, order, writeback = trial[rng.randrange(ROWS)]
            first, second = rng.sample(range(len(order)), 2)
            order[first], order[second] = order[second], order[first]
            writeback[:] = [second if p == first else first if p == second else p for p in writeback]
        else:
            _, _, writeback = trial[rng.randrange(ROWS)]
            first, second = rng.sample(range(len(writeback)), 2)
            writeback[first], writeback[second] = writeback[second], writeback[first]
        trial_cost = cost(trial)
        if trial_cost <= current_cost or rng.random() < math.exp((current_cost - trial_cost) / temperature):
            current, current_cost = trial, trial_cost
            if trial_cost < best_cost:
                best, best_cost = trial, trial_cost
        temperature = max(0.15, temperature * 0.99995)
        if step % 10000 == 0:
            print(f"search: step {step}, best {best_cost} cycles for 4 iterations", file=sys.stderr)
    cost(best)
    print("SCHEDULE = [")
    for row, order, writeback in best:
        print(f"    ({row}, {order}, {writeback}),")
    print("]")


def sv_list(values, width):
    """Format an unpacked array literal one element a line, as the formatter leaves it."""
    items = [f"      {width}'d{value}" for value in values]
    return "'{\n" + ",\n".join(items) + "\n  };"


def write_package(path, shifts):
    layer_rows = [row for row, _, _ in SCHEDULE]
    degrees = [len(read_order) for _, read_order, _ in SCHEDULE]
    bases = list(np.cumsum([0] + degrees[:-1]))
    entry_columns = [column for _, read_order, _ in SCHEDULE for column in read_order]
    entry_writeback = [position for _, _, order in SCHEDULE for position in order]
    entry_shifts = []
    for row, read_order, _ in SCHEDULE:
        for column in read_order:
            values = [int(shifts[ils, row, column]) for ils in range(LIFTING_SETS)]
            assert all(0 <= value < 256 for value in values)
            # Packed array element [ils] holds the shift of lifting set ils
            entry_shifts.append("{" + ", ".join(f"8'd{value}" for value in reversed(values)) + "}")
    last_layer = []
    for rows in range(ROWS + 1):
        used = [index for index, row in enumerate(layer_rows) if row < rows]
        last_layer.append(used[-1] if used else 0)

    lines = [
        "// BG2 layer schedule",
        "// Generated by rtl/ldpc/gen_bg2_schedule.py from the NR base graph 2 table; do not edit.",
        "",
        "package pbd_ldpc_schedule_pkg;",
        "",
        f"  localparam int SCHEDULE_LAYERS = {ROWS};",
        f"  localparam int SCHEDULE_ENTRIES = {len(entry_columns)};",
        f"  localparam int LIFTING_SETS = {LIFTING_SETS};",
        "",
        "  // Per layer position",
        f"  localparam logic [5:0] LAYER_ROW[SCHEDULE_LAYERS] = {sv_list(layer_rows, 6)}",
        f"  localparam logic [3:0] LAYER_DEGREE[SCHEDULE_LAYERS] = {sv_list(degrees, 4)}",
        f"  localparam logic [7:0] LAYER_BASE[SCHEDULE_LAYERS] = {sv_list(bases, 8)}",
        "",
        "  // Last layer position used when rows 0 to n-1 are decoded",
        f"  localparam logic [5:0] LAST_LAYER[SCHEDULE_LAYERS+1] = {sv_list(last_layer, 6)}",
        "",
        "  // Per circulant, in issue order",
        f"  localparam logic [5:0] ENTRY_COLUMN[SCHEDULE_ENTRIES] = {sv_list(entry_columns, 6)}",
        f"  localparam logic [3:0] ENTRY_WRITEBACK[SCHEDULE_ENTRIES] = {sv_list(entry_writeback, 4)}",
        "  localparam logic [LIFTING_SETS-1:0][7:0] ENTRY_SHIFT[SCHEDULE_ENTRIES] = '{",
    ]
    for index, value in enumerate(entry_shifts):
        lines.append("      " + value + ("," if index + 1 < len(entry_shifts) else ""))
    lines += ["  };", "", "endpackage", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    shifts, columns = load_base_graph()
    check_schedule(columns)
    if len(sys.argv) > 1 and sys.argv[1] == "--search":
        search(int(sys.argv[2]), int(sys.argv[3]))
        return
    path = sys.argv[1] if len(sys.argv) > 1 else OUTPUT
    print(f"schedule checked: {sum(len(c) for c in columns)} circulants in {ROWS} layers")
    one = cycle_model(ROWS, 1)
    ten = cycle_model(ROWS, 10)
    per_iteration = (ten - one) / 9
    print(f"cycle model at 42 rows: {one} cycles for 1 iteration, {ten} for 10, "
          f"{per_iteration:.1f} a further iteration ({per_iteration - 197:.1f} hazard cycles)")
    write_package(path, shifts)
    print(f"wrote {path}")


# Layer order: (row, columns in read order, read positions in write-back order), found
# by a search over cycle_model
SCHEDULE = [
    (5, [11, 15, 1, 7, 5, 0], [2, 1, 5, 4, 3, 0]),
    (37, [47, 13, 10], [1, 2, 0]),
    (22, [32, 2, 1], [2, 1, 0]),
    (25, [0, 5, 35], [0, 1, 2]),
    (16, [12, 11, 9, 26, 1], [2, 4, 1, 3, 0]),
    (29, [39, 4, 0], [2, 0, 1]),
    (7, [7, 5, 17, 13, 11, 1], [1, 4, 0, 3, 5, 2]),
    (6, [9, 16, 0, 5, 11, 7], [2, 4, 0, 3, 5, 1]),
    (2, [8, 12, 1, 10, 13, 4, 3, 0], [2, 3, 5, 4, 0, 7, 1, 6]),
    (38, [11, 48, 5, 1], [3, 0, 2, 1]),
    (11, [9, 13, 7, 0, 21], [3, 2, 1, 4, 0]),
    (17, [27, 1, 11, 12, 5], [3, 2, 0, 1, 4]),
    (18, [0, 6, 7, 28], [2, 3, 0, 1]),
    (9, [10, 8, 11, 1, 19], [0, 2, 3, 4, 1]),
    (23, [5, 33, 3, 0], [2, 3, 1, 0]),
    (14, [13, 11, 6, 1, 24], [1, 3, 0, 4, 2]),
    (33, [43, 7, 2, 10], [2, 3, 0, 1]),
    (13, [0, 23, 1, 8, 13], [0, 1, 4, 2, 3]),
    (15, [25, 10, 11, 0], [0, 2, 1, 3]),
    (24, [9, 2, 1, 34], [1, 2, 0, 3]),
    (21, [13, 8, 31, 0], [1, 3, 2, 0]),
    (35, [11, 5, 1, 45], [1, 0, 2, 3]),
    (36, [2, 46, 7, 0], [2, 0, 3, 1]),
    (12, [22, 3, 11, 1], [2, 3, 1, 0]),
    (32, [12, 5, 42, 0], [1, 0, 3, 2]),
    (20, [4, 30, 11, 1], [3, 1, 2, 0]),
    (3, [9, 2, 7, 8, 6, 13, 10, 1, 5, 4], [7, 3, 0, 5, 6, 4, 1, 9, 8, 2]),
    (4, [1, 14, 0, 11], [2, 3, 0, 1]),
    (40, [10, 50, 13, 2], [0, 3, 1, 2]),
    (10, [6, 0, 20, 1, 7], [1, 0, 3, 2, 4]),
    (34, [44, 12, 13, 0], [0, 1, 3, 2]),
    (28, [5, 1, 38, 2], [1, 0, 2, 3]),
    (27, [6, 37, 0], [1, 2, 0]),
    (41, [51, 11, 5, 1], [0, 2, 1, 3]),
    (26, [7, 2, 36, 13, 12], [2, 3, 1, 0, 4]),
    (19, [10, 29, 0, 1], [0, 2, 1, 3]),
    (30, [5, 9, 2, 7, 40], [0, 3, 4, 1, 2]),
    (8, [18, 0, 12, 1], [1, 3, 0, 2]),
    (0, [3, 10, 6, 9, 2, 0, 1, 11], [5, 6, 7, 4, 0, 3, 1, 2]),
    (39, [7, 12, 49, 0], [3, 1, 0, 2]),
    (31, [13, 41, 1], [1, 0, 2]),
    (1, [3, 4, 11, 8, 5, 9, 12, 0, 6, 7], [2, 5, 7, 9, 4, 0, 8, 1, 6, 3]),
]

if __name__ == "__main__":
    main()
