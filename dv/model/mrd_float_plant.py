#!/usr/bin/env python3
"""BER of the floating-point carrier recovery on a NumPy plant, with each impairment settable."""
import argparse
import math
import sys

import numpy as np
from scipy.special import erfc

import mrd_float_model as model

FRAME_LEN = 4096
SYMBOL_RATE = 53.125e9
ADC_SCALE = model.QAM_S / 4.0
START_WORDS = model.START_WORD


def awgn_ber(qam16, snr_db):
    snr = 10.0 ** (snr_db / 10.0)
    if not qam16:
        return 0.5 * erfc(math.sqrt(snr / 2.0))
    sigma = math.sqrt(10.0 / (2.0 * snr))
    q = lambda x: 0.5 * erfc(x / sigma / math.sqrt(2.0))
    return 0.25 * (3.0 * q(1.0) + 2.0 * q(3.0) - q(5.0))


def cfg_word(qam16, args):
    return (int(qam16) << 29) | (args.stages << 25) | (args.window << 23) | (args.avg_log2 << 19) \
        | (args.ring_l << 16) | (args.sections << 13) | args.deadzone


def laser_phase(rng, n, dfts, lw):
    """One laser phase for both polarizations: offset and Wiener noise."""
    steps = math.sqrt(2.0 * math.pi * lw / SYMBOL_RATE) * rng.standard_normal(n)
    return rng.uniform(0.0, 2.0 * math.pi) + 2.0 * math.pi * dfts * np.arange(n) \
        + np.concatenate([[0.0], np.cumsum(steps)[:-1]])


def adc(v):
    """ADC codes of one lane, scaled back to the equalizer output."""
    code = np.where(v >= 0, np.floor(v * ADC_SCALE + 0.5), -np.floor(-v * ADC_SCALE + 0.5))
    return np.clip(code, -128, 127) * (model.QAM_S / ADC_SCALE)


def transmit(rng, n, pol, qam16):
    """Line points, nibbles and frame positions of one polarization, pilots as the testbench sends them."""
    pos = (int(rng.integers(0, FRAME_LEN)) + np.arange(n)) % FRAME_LEN
    bits = rng.integers(0, 2, size=(n, 4))
    if qam16:
        re = np.where(bits[:, 0] == 1, -1.0, 1.0) * np.where(bits[:, 1] == 1, 1.0, 3.0)
        im = np.where(bits[:, 2] == 1, -1.0, 1.0) * np.where(bits[:, 3] == 1, 1.0, 3.0)
        nibble = (bits[:, 0] << 3) | (bits[:, 1] << 2) | (bits[:, 2] << 1) | bits[:, 3]
        pilot_level = 3.0
    else:
        re = np.where(bits[:, 0] == 1, -1.0, 1.0) * math.sqrt(5.0)
        im = np.where(bits[:, 1] == 1, -1.0, 1.0) * math.sqrt(5.0)
        nibble = (bits[:, 0] << 1) | bits[:, 1]
        pilot_level = math.sqrt(5.0)

    # Start word in the first 16 pilots of a frame, quadrant 0 in the others
    pilot = pos % model.BLOCK_LEN == 0
    index = pos // model.BLOCK_LEN
    quadrant = np.where(index < model.WORD_LEN, (START_WORDS[pol] >> (2 * np.minimum(index, 15))) & 3, 0)
    re = np.where(pilot, np.where((quadrant == 0) | (quadrant == 3), pilot_level, -pilot_level), re)
    im = np.where(pilot, np.where(quadrant < 2, pilot_level, -pilot_level), im)
    nibble = np.where(pilot, 0, nibble)
    return re + 1j * im, nibble, pos


def run(args, seed):
    rng = np.random.default_rng(seed)
    n = args.symbols
    qam16 = args.format == 1

    phase = laser_phase(rng, n, args.dfts, args.lw)
    sigma = math.sqrt(10.0 / (2.0 * 10.0 ** (args.snr / 10.0)))

    received, tags = [], []
    for pol in range(2):
        sent, nibble, pos = transmit(rng, n, pol, qam16)
        line = sent + args.isi * (np.concatenate([[0.0], sent[:-1]]) + np.concatenate([sent[1:], [0.0]]))
        r = line * np.exp(1j * phase)

        # Q lane late by a fraction of a symbol
        late = np.concatenate([[0.0], r.imag[:-1]])
        r = r.real + 1j * ((1.0 - args.skew) * r.imag + args.skew * late)
        r = r + sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))

        # ADC, then the front end and centre-spike taps at unit gain
        received.append(adc(r.real) + 1j * adc(r.imag))
        tags.append({"sent": np.ones(n, bool), "format": np.full(n, int(qam16)), "pos": pos, "nibble": nibble})

    words = n // model.BLOCK_LEN
    cfg = np.full((words, 2), cfg_word(qam16, args), dtype=np.int64)
    if args.ideal_carrier:
        out = np.stack(received) * np.exp(-1j * phase)[None, :]
        formats = np.full(n, int(qam16))
    else:
        out, formats, _, _, _ = model.carrier_recovery(received[0], received[1], np.ones(words, bool),
                                                       np.zeros((words, 2), dtype=np.int64), cfg, model.BLOCK_LEN)
    nibbles, trackers = model.decide(out, formats, np.ones(n, bool), tags)

    errors = bits = 0
    for pol in range(2):
        data = (tags[pol]["pos"] % model.BLOCK_LEN != 0) & (np.arange(n) >= args.skip)
        errors += int(model.popcount4(nibbles[pol][data] ^ tags[pol]["nibble"][data]).sum())
        bits += (4 if qam16 else 2) * int(data.sum())
    return errors, bits, sum(t.slips for t in trackers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--format", type=int, default=1)
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--dfts", type=float, default=0.0)
    parser.add_argument("--lw", type=float, default=0.0, help="total linewidth, Hz")
    parser.add_argument("--isi", type=float, default=0.0, help="symmetric ISI tap, left in the signal")
    parser.add_argument("--skew", type=float, default=0.0, help="Q lane delay, symbols (below 1)")
    parser.add_argument("--stages", type=int, default=6)
    parser.add_argument("--window", type=int, default=2)
    parser.add_argument("--avg-log2", type=int, default=9)
    parser.add_argument("--ring-l", type=int, default=3)
    parser.add_argument("--sections", type=int, default=2)
    parser.add_argument("--deadzone", type=int, default=1043)
    parser.add_argument("--ideal-carrier", action="store_true", help="remove the true phase instead")
    parser.add_argument("--symbols", type=int, default=1 << 19, help="per polarization and seed")
    parser.add_argument("--skip", type=int, default=1 << 16, help="symbols left out at the start")
    parser.add_argument("--seeds", type=int, default=4)
    args = parser.parse_args()

    errors = bits = slips = 0
    for seed in range(1, args.seeds + 1):
        e, b, s = run(args, seed)
        errors, bits, slips = errors + e, bits + b, slips + s
    print(f"BER {errors / bits:.3e} ({errors} errors in {bits} bits), AWGN {awgn_ber(args.format == 1, args.snr):.3e}, "
          f"{slips} slips")
    return 0


if __name__ == "__main__":
    sys.exit(main())
