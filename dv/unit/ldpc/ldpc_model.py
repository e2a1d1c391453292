"""Fixed-point model of the LDPC engine's layered normalized min-sum decoder."""

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

APP_MAX = 127
MAGNITUDE_MAX = 63
COLUMNS = 52
INFO_COLUMNS = 10


# Check-message magnitude rules: normalization with rounding to nearest (halves up), or an
# offset. The engine uses SCALING, and normalization.py compares the others with it.
SCALINGS = {
    "0.75": lambda magnitude: (3 * magnitude + 2) >> 2,
    "0.8125": lambda magnitude: (13 * magnitude + 8) >> 4,
    "0.875": lambda magnitude: (7 * magnitude + 4) >> 3,
    "offset2": lambda magnitude: np.maximum(magnitude - 2, 0),
}
SCALING = "0.75"


def scale(magnitude, scaling=SCALING):
    """Scale a min-sum magnitude by the engine's rule or another one of SCALINGS."""
    return SCALINGS[scaling](magnitude)


def decode(app_columns, zc, ils, rows, limit, early_stop, layer_rows, scaling=SCALING):
    """Decode one job.

    app_columns: int array (52, zc) of initial APP values (channel LLRs, 0 for the
    punctured and untransmitted columns). layer_rows: base graph rows in layer order.
    Returns (hard bits of the 10 information columns as a (10, zc) array,
    iterations used, converged).
    """
    hard, iterations, converged = decode_codeword(app_columns, zc, ils, rows, limit, early_stop,
                                                  layer_rows, scaling)
    return hard[:INFO_COLUMNS], iterations, converged


def decode_codeword(app_columns, zc, ils, rows, limit, early_stop, layer_rows, scaling=SCALING):
    """Decode one job as decode() does, returning the hard bits of all 52 columns."""
    base = _load_basegraph(ils, 2).astype(int)
    app = np.array(app_columns, dtype=np.int32)
    layers = [row for row in layer_rows if row < rows]
    edges = {row: [c for c in range(COLUMNS) if base[row, c] >= 0] for row in layers}
    messages = {row: np.zeros((len(edges[row]), zc), dtype=np.int32) for row in layers}

    converged = False
    iteration = 0
    for iteration in range(limit):
        failed = False
        for row in layers:
            columns = edges[row]
            shifts = [int(base[row, c]) % zc for c in columns]
            value = np.stack([np.roll(app[c], -s) for c, s in zip(columns, shifts)])
            hard_before = value < 0

            # Row parity of the hard decisions as read
            if np.any(np.bitwise_xor.reduce(hard_before, axis=0)):
                failed = True

            q = np.clip(value - messages[row], -APP_MAX, APP_MAX)
            magnitude = np.minimum(np.abs(q), MAGNITUDE_MAX)
            negative = q < 0
            order = np.argsort(magnitude, axis=0, kind="stable")
            min1 = np.take_along_axis(magnitude, order[:1], axis=0)[0]
            min2 = np.take_along_axis(magnitude, order[1:2], axis=0)[0]
            parity = np.bitwise_xor.reduce(negative, axis=0)
            selected = np.where(np.arange(len(columns))[:, None] == order[0][None, :], min2, min1)
            sign_negative = np.logical_xor(negative, parity[None, :])
            scaled = scale(selected, scaling)
            new_message = np.where(sign_negative, -scaled, scaled)
            updated = np.clip(q + new_message, -APP_MAX, APP_MAX)
            messages[row] = new_message

            # A changed hard decision means the iteration has not settled
            if np.any((updated < 0) != hard_before):
                failed = True

            for index, (column, shift) in enumerate(zip(columns, shifts)):
                app[column] = np.roll(updated[index], shift)

        converged = not failed
        if early_stop and converged:
            break

    # A decode that ends at the limit without a settled iteration is judged by the syndrome of
    # its final hard decisions, so a codeword reached in the last iteration counts
    if not converged:
        converged = syndrome_zero(app, base, zc, layers, edges)

    hard = (app < 0).astype(np.uint8)
    return hard, iteration + 1, converged


def syndrome_zero(app, base, zc, layers, edges):
    """True when every decoded row's parity of the hard decisions is even."""
    for row in layers:
        value = np.stack([np.roll(app[c], -(int(base[row, c]) % zc)) for c in edges[row]])
        if np.any(np.bitwise_xor.reduce(value < 0, axis=0)):
            return False
    return True
