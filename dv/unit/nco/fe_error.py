#!/usr/bin/env python3
"""Measure the front end arithmetic error against an unrounded model."""
import argparse
import pathlib
import sys

import numpy as np
import scipy.signal as signal

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "int"))

import int_ref  # noqa: E402
import nco_ref  # noqa: E402

OUTPUT_RATE = 2400e6
BAND = 20e6
# Five arbitrary words, then 0.1, 0.3 and 0.4 of the output rate
CARRIER_WORDS = (0x2468ACE1, 0x5A3C96E7, 0x7FFFFFFF, 0x0ACE1357, 0x3C000001,
                 0x1999999A, 0x4CCCCCCD, 0x66666666)


def measure(word, tone=3.1e6, amplitude=0.9, gain=32768, slots=8192, band=BAND):
    """In-band error power (dBFS) and largest spur (dBc) for one carrier word."""
    slot_index = np.arange(slots)
    angle = 2 * np.pi * tone * slot_index * 16 / OUTPUT_RATE
    i_slots = np.round(amplitude * 32767 * np.cos(angle)).astype(np.int64)
    q_slots = np.round(amplitude * 32767 * np.sin(angle)).astype(np.int64)

    i_int = int_ref.interpolate(i_slots)
    q_int = int_ref.interpolate(q_slots)
    i_float = int_ref.interpolate_float(i_slots)
    q_float = int_ref.interpolate_float(q_slots)

    count = len(i_int)
    phases = (np.arange(count, dtype=np.int64) * word) & nco_ref.MASK32
    x_exact = nco_ref.mix_array(i_int, q_int, phases, np.full(count, gain)) / 2.0**18
    theta = 2 * np.pi * phases / 2.0**32
    x_ideal = gain / 2.0**15 * (i_float * np.cos(theta) - q_float * np.sin(theta))
    x_quadrature = gain / 2.0**15 * (i_float * np.sin(theta) + q_float * np.cos(theta))

    # skip the filter start-up
    error = (x_exact - x_ideal)[1024:]

    # A static gain and phase error is not noise to the loop, so we fit it
    # out and report it on its own.
    basis = np.stack([x_ideal[1024:], x_quadrature[1024:]], axis=1)
    fit, _, _, _ = np.linalg.lstsq(basis, error, rcond=None)
    error = error - basis @ fit
    gain_db = 20 * np.log10(np.hypot(fit[0], fit[1]) + 1e-300)
    length = len(error)
    window = signal.windows.blackmanharris(length)
    spectrum = np.fft.rfft(error * window)
    freqs = np.fft.rfftfreq(length, 1 / OUTPUT_RATE)
    carrier = word / 2.0**32 * OUTPUT_RATE
    if carrier > OUTPUT_RATE / 2:
        carrier = OUTPUT_RATE - carrier

    # power: scale by the window's noise bandwidth
    power = np.abs(spectrum) ** 2 * 2 / (np.sum(window**2) * length)
    in_band = np.abs(freqs - carrier) <= band / 2
    band_power = np.sum(power[in_band])
    band_dbfs = 10 * np.log10(band_power / 0.5 + 1e-300)

    # spurs: amplitude spectrum of the error, tone bins left out
    amplitude_spectrum = np.abs(spectrum) * 2 / np.sum(window)
    signal_freq = abs(carrier + tone) if carrier + tone <= OUTPUT_RATE / 2 else OUTPUT_RATE - carrier - tone
    keep = np.abs(freqs - signal_freq) > 8 * OUTPUT_RATE / length
    spur_dbc = 20 * np.log10(amplitude_spectrum[keep].max() / (amplitude * gain / 32768))
    return band_dbfs, spur_dbc, gain_db


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, default=8192)
    parser.add_argument("--band", type=float, default=BAND / 1e6, help="band around the carrier in MHz")
    args = parser.parse_args()
    worst_band = worst_spur = worst_gain = -1e9
    for word in CARRIER_WORDS:
        band_dbfs, spur_dbc, gain_db = measure(word, slots=args.slots, band=args.band * 1e6)
        worst_band = max(worst_band, band_dbfs)
        worst_spur = max(worst_spur, spur_dbc)
        worst_gain = max(worst_gain, gain_db)
        print("ftw 0x%08X  in-band error %.1f dBFS  largest spur %.1f dBc  gain error %.1f dB" % (word, band_dbfs, spur_dbc, gain_db))
    print("worst: in-band error %.1f dBFS, largest spur %.1f dBc, gain error %.1f dB" % (worst_band, worst_spur, worst_gain))


if __name__ == "__main__":
    main()
