import numpy as np


def _extra_bits(rng, shape):
    # H/E code, fine-grain bit and reserved bits
    return rng.integers(0, 128, size=shape) << 9


def empty(cfg):
    return np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)


def sparse(cfg, rng, deposits=(0, 12), halo=True, et_range=None):
    """Deposits whose local maxima are never within each other's merge window."""
    grid = empty(cfg)
    low, high = et_range or (1, cfg.et_mask)
    wanted = int(rng.integers(deposits[0], deposits[1] + 1))
    centres = []
    for _ in range(40 * max(wanted, 1)):
        if len(centres) >= wanted:
            break
        if halo:
            row = int(rng.integers(1, cfg.grid_rows - 1))
            col = int(rng.integers(1, cfg.grid_cols - 1))
        else:
            row = int(rng.integers(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows))
            col = int(rng.integers(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols))
        # Chebyshev distance 3 keeps the 3 x 3 boxes apart and rules out the merge window
        if all(max(abs(row - r), abs(col - c)) >= 3 for r, c in centres):
            centres.append((row, col))
    for row, col in centres:
        peak = int(rng.integers(low, high + 1))
        grid[row, col] = peak
        for dr in (-1, 0, 1):
            for dc in (-1, 0, 1):
                if (dr or dc) and peak > 1 and rng.random() < 0.5:
                    grid[row + dr, col + dc] = int(rng.integers(0, peak))
    return grid | _extra_bits(rng, grid.shape) * (rng.random(grid.shape) < 0.3)


def dense(cfg, rng):
    shape = (cfg.grid_rows, cfg.grid_cols)
    pick = rng.random(shape)
    small = rng.integers(1, min(40, cfg.et_mask) + 1, size=shape)
    large = rng.integers(1, cfg.et_mask + 1, size=shape)
    grid = np.where(pick < 0.35, 0, np.where(pick < 0.8, small, large))
    return grid | _extra_bits(rng, shape)


def dense_ntt(cfg, rng, ntt, threshold):
    """Dense grid with exactly ntt core towers above threshold, the rest at or below it."""
    shape = (cfg.grid_rows, cfg.grid_cols)
    grid = np.where(rng.random(shape) < 0.3, 0, rng.integers(1, min(40, cfg.et_mask) + 1, size=shape))
    large = rng.random(shape) < 0.15
    grid = np.where(large, rng.integers(1, cfg.et_mask + 1, size=shape), grid)

    rows = slice(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows)
    cols = slice(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols)
    core = grid[rows, cols]
    above = np.zeros(core.size, dtype=bool)
    above[rng.choice(core.size, size=ntt, replace=False)] = True
    above = above.reshape(core.shape)
    high = np.maximum(core, threshold + 1)
    low = np.minimum(core, threshold)
    grid[rows, cols] = np.where(above, high, low)
    return grid | _extra_bits(rng, shape)
