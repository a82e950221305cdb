#!/usr/bin/env python3
"""Mean reading of the X to Y phase measurement against the true offset (NumPy).

  tb_mrd_eqad_phase_model.py [--runs N] [--common RAD]

Slicer words as mrd_pilot forms them, with X at common - offset/2 and Y at
common + offset/2 and AWGN, measured with the fixed-point rule of
doc/adaptation.rst over 4,096 symbols per polarization.
"""
import argparse
import math

import numpy as np

COEF_FRAC = 6
SYMBOLS = 4096
UNIT = 65536 / (2 * math.pi)


def coef(c, d):
    return np.round(c * 2 ** (16 + COEF_FRAC) / (2 * math.pi * (c * c + d * d)))


def slice_level(v, qam):
    if not qam:
        return np.where(v >= 0, 143, -143)
    return np.where(v >= 128, 192, np.where(v >= 0, 64, np.where(v >= -128, -64, -192)))


def phase_sum(rng, qam, phi, snr_db):
    levels, es = (np.array([-192, -64, 64, 192]), 40960) if qam else (np.array([-143, 143]), 40898)
    s = rng.choice(levels, SYMBOLS) + 1j * rng.choice(levels, SYMBOLS)
    sigma = math.sqrt(es / (2 * 10 ** (snr_db / 10)))
    r = s * np.exp(1j * phi) + sigma * (rng.standard_normal(SYMBOLS) + 1j * rng.standard_normal(SYMBOLS))
    c_re = np.clip(np.round(r.real), -1024, 1023)
    c_im = np.clip(np.round(r.imag), -1024, 1023)
    l_re = slice_level(c_re, qam)
    l_im = slice_level(c_im, qam)
    a = np.sign(l_im) * coef(np.abs(l_im), np.abs(l_re))
    b = np.sign(l_re) * coef(np.abs(l_re), np.abs(l_im))
    return int(np.sum((c_re - l_re) * a - (c_im - l_im) * b))


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("--runs", type=int, default=20)
    ap.add_argument("--common", type=float, default=0.0)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    for qam, snr in ((False, 20.0), (True, 26.0), (False, 9.8), (True, 16.5)):
        print(f"{'16QAM' if qam else 'QPSK'} at {snr} dB")
        for offset in np.arange(-0.5, 0.51, 0.1):
            readings = []
            for _ in range(args.runs):
                sx = phase_sum(rng, qam, args.common - offset / 2, snr)
                sy = phase_sum(rng, qam, args.common + offset / 2, snr)
                readings.append(((sx - sy + (1 << 17)) >> 18) / UNIT)
            readings = np.array(readings)
            print(f"  offset {offset:+.2f} rad: reading {readings.mean():+.4f} rad, "
                  f"std {readings.std():.4f} rad")


if __name__ == "__main__":
    main()
