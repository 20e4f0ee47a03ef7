import numpy as np


def plateau(grid, rows, cols, et):
    for row in rows:
        for col in cols:
            grid[row, col] = et


def build(sc):
    cfg = sc.cfg
    shapes = {
        12: ((3, 4), (10, 11)),      # across the top core edge
        13: ((11, 12), (20, 21)),    # across the bottom core edge
        14: ((6, 7), (3, 4)),        # across the left core edge
        15: ((8, 9), (31, 32)),      # across the right core edge
    }
    for number, (rows, cols) in shapes.items():
        grid = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
        plateau(grid, rows, cols, 50)
        sc.towers(number, grid)

    # U shape: two maxima two columns apart
    grid = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
    plateau(grid, (7,), (10, 11, 12), 40)
    grid[6, 10] = grid[6, 12] = 40
    sc.towers(16, grid)

    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(16)

    def one_maximum_per_plateau(model):
        for number, (rows, cols) in shapes.items():
            maxima = model.crossing(number).result.maxima
            assert [(m.row, m.col) for m in maxima] == [(rows[0], cols[0])], (number, maxima)
        maxima = model.crossing(16).result.maxima
        assert [(m.row, m.col) for m in maxima] == [(6, 10), (6, 12)], maxima

    sc.check(one_maximum_per_plateau)
