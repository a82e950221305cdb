#!/usr/bin/env python3
"""Bit error rate of blocks predicted across random invalid words, from the laser walk alone."""
import argparse
import math
import sys

import numpy as np
from scipy.special import erfc

BLOCK_LEN = 64
SYMBOL_RATE = 53.125e9


def tail(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def axis_errors(v, sent, sigma, qam16):
    """Expected bit errors of one axis sent at level sent and received at v, levels in units of S."""
    # Each probability is taken from its own tail, because 1 - p loses a small p
    sign = tail(v / sigma) if sent > 0 else tail(-v / sigma)
    if not qam16:
        return sign
    a = abs(v)
    outside = tail((2.0 - a) / sigma) + tail((2.0 + a) / sigma)
    inside = tail((a - 2.0) / sigma) - tail((a + 2.0) / sigma) if a >= 2.0 else 1.0 - outside
    return sign + (outside if abs(sent) == 1 else inside)


def ber_turned(angle, sigma, qam16):
    """BER of points turned by a fixed angle, AWGN of sigma per axis."""
    levels = np.array([-3.0, -1.0, 1.0, 3.0]) if qam16 else np.array([-1.0, 1.0]) * math.sqrt(5.0)
    points = (levels[:, None] + 1j * levels[None, :]).reshape(-1)
    turned = points * np.exp(1j * angle)
    total = sum(axis_errors(t.real, p.real, sigma, qam16) + axis_errors(t.imag, p.imag, sigma, qam16)
                for t, p in zip(turned, points))
    return total / (len(points) * (4 if qam16 else 2))


def ber_spread(variance, sigma, qam16, nodes):
    """BER with a Gaussian phase error of the given variance."""
    x, w = nodes
    return float(sum(wi * ber_turned(math.sqrt(variance) * xi, sigma, qam16) for xi, wi in zip(x, w)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--format", type=int, default=1)
    parser.add_argument("--snr", type=float, default=26.0, help="dB")
    parser.add_argument("--lw", type=float, default=0.5e6, help="total linewidth, Hz")
    parser.add_argument("--invalid", type=float, nargs="+", default=[0.1], help="probability that a word is invalid")
    parser.add_argument("--parallel", type=int, default=16, help="16 or 32, where a block spans several words")
    parser.add_argument("--base-error", type=float, nargs="+", default=[0.02],
                        help="rms error of the angle the prediction starts from, rad")
    parser.add_argument("--bits", type=float, default=63000.0, help="bits of a count, for the expected errors")
    args = parser.parse_args()
    if args.parallel not in (16, 32):
        parser.error("at 64 and 128 a block without an estimate has no valid symbol")

    qam16 = args.format == 1
    sigma = math.sqrt(10.0 / (2.0 * 10.0 ** (args.snr / 10.0)))
    walk = 2.0 * math.pi * args.lw * BLOCK_LEN / SYMBOL_RATE
    x, w = np.polynomial.hermite_e.hermegauss(40)
    nodes = (x, w / w.sum())
    words = BLOCK_LEN // args.parallel
    offset = (np.arange(BLOCK_LEN) - (BLOCK_LEN - 1) / 2.0) / BLOCK_LEN
    print(f"walk {math.sqrt(walk):.4f} rad rms per block, AWGN BER {ber_turned(0.0, sigma, qam16):.2e}")
    print("invalid base_error predicted_share ber_predicted ber expected_errors")

    # A valid symbol sits in a predicted block when another word of its block is
    # invalid. That block is g blocks past the last one with an estimate, with g
    # geometric, and the prediction's error is the base error plus the walk from
    # the middle of that block to the symbol.
    for invalid in args.invalid:
        valid = 1.0 - invalid
        estimated = valid**words
        share = 1.0 - valid ** (words - 1)
        for base in args.base_error:
            predicted = 0.0
            g = 1
            while True:
                weight = (1.0 - estimated) ** (g - 1) * estimated
                if weight < 1e-9:
                    break
                predicted += weight * np.mean([ber_spread(base**2 + walk * (g + d), sigma, qam16, nodes)
                                               for d in offset])
                g += 1
            ber = share * predicted
            print(f"{invalid:.2f} {base:.3f} {share:.3f} {predicted:.2e} {ber:.2e} {ber * args.bits:.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
