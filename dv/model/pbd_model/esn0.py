"""Spread of the Es/N0 estimate and the sanity bound of the top-level tests."""

import argparse
import math
import sys

import numpy as np

from . import modem, spec

SANITY_MARGIN_DB = 1.0
SANITY_DEVIATIONS = 3.0
DB_PER_NEPER = 10 / math.log(10)


def energy_spread(modulation, ratio_q12=None):
    """Variance of the point energy over a uniform draw of points, zero for PSK."""
    points, _ = modem.constellation(modulation, ratio_q12, modem.default_apsk_labels())
    return float(np.mean(np.abs(points) ** 4) - np.mean(np.abs(points) ** 2) ** 2)


def deviation_db(data_symbols, esn0_db, modulation="QPSK", ratio_q12=None):
    """Standard deviation in dB of a data-aided estimate over the data symbols of one burst."""
    ratio = 10 ** (esn0_db / 10)
    spread = energy_spread(modulation, ratio_q12) if modulation == "16APSK" else 0.0
    return DB_PER_NEPER * math.sqrt((1 + 2 / ratio + spread) / data_symbols)


def sanity_tolerance_db(data_symbols, esn0_db, modulation="QPSK", ratio_q12=None, margin_db=SANITY_MARGIN_DB,
                        deviations=SANITY_DEVIATIONS):
    """Half-width of the band around the true Es/N0 in which a report must lie."""
    return margin_db + deviations * deviation_db(data_symbols, esn0_db, modulation, ratio_q12)


def estimate_db(received, sent):
    """Data-aided estimate from the correlation with the sent points, as the decoder-aided report forms it."""
    correlation = np.sum(np.real(received * np.conj(sent)))
    energy = np.sum(np.abs(sent) ** 2)
    power = np.sum(np.abs(received) ** 2)
    signal = correlation**2 / energy
    return 10 * np.log10(signal / (power - signal))


def simulate_deviation_db(modulation, data_symbols, esn0_db, bursts, seed, ratio_q12=None):
    """Mean error and standard deviation in dB of the estimate over many noisy bursts."""
    rng = np.random.default_rng(seed)
    bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
    ratio = ratio_q12 or modem.APSK_RATIO_DEFAULT[7]
    labels = modem.default_apsk_labels()
    noise_rms = 10 ** (-esn0_db / 20)
    errors = np.empty(bursts)
    for burst in range(bursts):
        sent = modem.map_bits(rng.integers(0, 2, data_symbols * bits_per_symbol), modulation, ratio, labels)
        noise = noise_rms / math.sqrt(2) * (rng.standard_normal(data_symbols) + 1j * rng.standard_normal(data_symbols))
        errors[burst] = estimate_db(sent + noise, sent) - esn0_db
    return float(np.mean(errors)), float(np.std(errors))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, nargs="+", default=[28, 128, 400, 1000, 4000])
    parser.add_argument("--esn0", type=float, nargs="+", default=[0.0, 5.0, 10.0, 15.0])
    parser.add_argument("--bursts", type=int, default=4000)
    arguments = parser.parse_args(argv)

    # Print the closed form beside the simulated QPSK spread
    for data_symbols in arguments.symbols:
        for esn0_db in arguments.esn0:
            _, simulated = simulate_deviation_db("QPSK", data_symbols, esn0_db, arguments.bursts, data_symbols)
            print(f"N {data_symbols:5d}  Es/N0 {esn0_db:5.1f} dB  deviation {deviation_db(data_symbols, esn0_db):.3f} dB"
                  f"  simulated {simulated:.3f} dB  bound +-{sanity_tolerance_db(data_symbols, esn0_db):.2f} dB",
                  flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
