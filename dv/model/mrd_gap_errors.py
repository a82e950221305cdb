#!/usr/bin/env python3
"""Bit errors of the floating-point carrier recovery with random invalid words, by where they fall."""
import argparse
import math
import sys

import numpy as np

import mrd_float_model as model
import mrd_float_plant as plant

# Where a valid data symbol sits: its block has an estimate and so had the one
# before it, its block has an estimate after one without, or it has none and
# is turned by the predicted angle.
# Slip takes the symbols of blocks with an estimate that leave carrier recovery
# and the pilot correction a quarter turn or more off.
KINDS = ("steady", "after_gap", "predicted", "slip")


# Pilot corrections with the symbol from which each applies
def record_corrections(log, pilot=model.PilotTracker.pilot):
    def wrapped(self, q, valid, block):
        before = self.c
        lost = pilot(self, q, valid, block)
        if self.c != before:
            log.append((self, block * model.BLOCK_LEN + self.slot + 1, self.c))
        return lost
    model.PilotTracker.pilot = wrapped


def run(args, invalid, dfts, seed):
    rng = np.random.default_rng(seed)
    n = args.symbols
    qam16 = args.format == 1
    words = n // args.parallel
    words_per_block = max(1, model.BLOCK_LEN // args.parallel)
    blocks_per_word = max(1, args.parallel // model.BLOCK_LEN)

    # Jumps of the residual, each a new frequency whose flag carries the NCO step,
    # with a gap that begins at the flagged block
    nblocks = n // model.BLOCK_LEN
    first_block = args.skip // model.BLOCK_LEN
    extra = np.zeros(n)
    word_valid = np.ones(words, dtype=bool)
    freq_new = np.zeros((words, 2), dtype=np.int64)
    freq_change = np.zeros(words)
    if args.jump:
        levels = (args.jump, 0.0, -args.jump, 0.0)
        for i, b in enumerate(range(first_block | (blocks_per_word - 1), nblocks, args.jump_blocks)):
            word, slot = (b * words_per_block, 0) if words_per_block > 1 else divmod(b, blocks_per_word)
            freq_new[word, slot] = 1
            freq_change[word] = levels[(i - 1) % 4] - levels[i % 4]
            extra[b * model.BLOCK_LEN:] = levels[i % 4]
            gap = rng.integers(args.jump_gap[0], args.jump_gap[1] + 1)
            word_valid[b * model.BLOCK_LEN // args.parallel:(b + gap) * model.BLOCK_LEN // args.parallel] = False

    # Laser phase, then the same line and ADC as the NumPy plant
    phase = plant.laser_phase(rng, n, dfts, args.lw)
    phase += 2.0 * math.pi * np.concatenate([[0.0], np.cumsum(extra)[:-1]])
    sigma = 0.0 if args.snr is None else math.sqrt(10.0 / (2.0 * 10.0 ** (args.snr / 10.0)))
    received, tags = [], []
    for pol in range(2):
        sent, nibble, pos = plant.transmit(rng, n, pol, qam16)
        r = sent * np.exp(1j * phase)
        r = r + sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        received.append(plant.adc(r.real) + 1j * plant.adc(r.imag))
        tags.append({"sent": np.ones(n, bool), "format": np.full(n, int(qam16)), "pos": pos, "nibble": nibble})

    # Gaps start once the pilot logic has framed, as in the top-level tests.
    # Random invalid words come alone or in bursts, long gaps at a fixed spacing.
    starts = rng.uniform(size=words) < invalid / args.burst
    burst = np.convolve(starts, np.ones(args.burst))[:words] > 0
    word_valid &= ~burst | (np.arange(words) * args.parallel < args.skip)
    b = first_block
    for _ in range(args.gaps):
        gap = rng.integers(args.gap_blocks[0], args.gap_blocks[1] + 1)
        word_valid[b * model.BLOCK_LEN // args.parallel:(b + gap) * model.BLOCK_LEN // args.parallel] = False
        b += gap + args.gap_spacing
    cfg = np.full((words, 2), plant.cfg_word(qam16, args), dtype=np.int64)

    # Clears from the first gap on, the residual unchanged. AVG_LOG2 moves
    # between its setting and the one next to it.
    if args.clear_blocks > 0:
        other = argparse.Namespace(**vars(args))
        other.avg_log2 = args.avg_log2 ^ 1
        codes = (plant.cfg_word(qam16, args), plant.cfg_word(qam16, other))
        kinds = {"both": ("freq", "avg"), "freq": ("freq",), "avg": ("avg",)}[args.clears]
        changes = 0
        for i, b in enumerate(range(first_block, nblocks, args.clear_blocks)):
            word, slot = (b * words_per_block, 0) if words_per_block > 1 else divmod(b, blocks_per_word)
            if kinds[i % len(kinds)] == "freq":
                freq_new[word, slot] = 1
            else:
                changes += 1
                cfg[word, slot:] = codes[changes % 2]
                cfg[word + 1:] = codes[changes % 2]
    # Other predictions for comparison: from the last block's own angle, and
    # from it with the true advance of the line
    known = model.wrap_quarter(2.0 * math.pi * model.BLOCK_LEN * dfts) if args.predict == "known" else None
    out, formats, _, _, _ = model.carrier_recovery(received[0], received[1], word_valid, freq_new, cfg,
                                                   args.parallel, freq_change, args.predict != "spec", known)
    ideal = np.stack(received) * np.exp(-1j * phase)[None, :]
    symbol_valid = np.repeat(word_valid, args.parallel)

    # Kind of every symbol from the estimate flags of its block and the block before
    estimated = np.repeat(word_valid, blocks_per_word).reshape(-1, words_per_block).all(axis=1)
    before = np.concatenate([[True], estimated[:-1]])
    kind = np.where(~estimated, 2, np.where(before, 0, 1))
    kind = np.repeat(kind, model.BLOCK_LEN)[None, :].repeat(2, axis=0)

    counts = {"bits": 0, "slips": 0, "losses": 0}
    for name, signal in (("model", out), ("ideal", ideal)):
        log = []
        record_corrections(log)
        nibbles, trackers = model.decide(signal, formats, symbol_valid, tags)
        if name == "model":
            counts["slips"] = sum(t.slips for t in trackers)
            counts["losses"] = sum(t.frame_losses + (t.state != "FRAMED") for t in trackers)
        symbol_kind = kind.copy()
        for pol in range(2):
            correction = np.zeros(n)
            for tracker, at, c in log:
                if tracker is trackers[pol]:
                    correction[at:] = c
            error = np.angle(signal[pol] * np.conj(received[pol])) + phase - correction * math.pi / 2
            off = np.abs(np.angle(np.exp(1j * error))) > math.pi / 4
            symbol_kind[pol][off & (kind[pol] != 2)] = 3
        for k, label in enumerate(KINDS):
            counts[f"{name}_{label}"] = 0
        for pol in range(2):
            data = symbol_valid & (tags[pol]["pos"] % model.BLOCK_LEN != 0) & (np.arange(n) >= args.skip)
            errors = model.popcount4(nibbles[pol] ^ tags[pol]["nibble"])
            for k, label in enumerate(KINDS):
                counts[f"{name}_{label}"] += int(errors[data & (symbol_kind[pol] == k)].sum())
            if name == "model":
                counts["bits"] += (4 if qam16 else 2) * int(data.sum())
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--format", type=int, default=1)
    parser.add_argument("--snr", type=float, help="dB, noise-free when left out")
    parser.add_argument("--lw", type=float, default=0.0, help="total linewidth, Hz")
    parser.add_argument("--dfts", type=float, nargs="+", default=[1e-4, 2e-4, 5e-4, 1e-3])
    parser.add_argument("--invalid", type=float, nargs="+", default=[0.0, 0.05, 0.1, 0.15, 0.2],
                        help="probability that a word is invalid")
    parser.add_argument("--parallel", type=int, default=16)
    parser.add_argument("--stages", type=int, default=6)
    parser.add_argument("--window", type=int, default=2)
    parser.add_argument("--avg-log2", type=int, default=9)
    parser.add_argument("--ring-l", type=int, default=3)
    parser.add_argument("--sections", type=int, default=2)
    parser.add_argument("--deadzone", type=int, default=1043)
    parser.add_argument("--symbols", type=int, default=1 << 19, help="per polarization and seed")
    parser.add_argument("--skip", type=int, default=1 << 17, help="symbols left out at the start")
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--clear-blocks", type=int, default=0,
                        help="blocks from one clear to the next once gaps start, none when 0")
    parser.add_argument("--clears", choices=("both", "freq", "avg"), default="both",
                        help="new frequencies, AVG_LOG2 changes or both in turn")
    parser.add_argument("--burst", type=int, default=1, help="invalid words per burst")
    parser.add_argument("--gaps", type=int, default=0, help="long gaps once gaps start")
    parser.add_argument("--gap-blocks", type=int, nargs=2, default=[40, 160], help="shortest and longest")
    parser.add_argument("--gap-spacing", type=int, default=192, help="blocks with estimates between long gaps")
    parser.add_argument("--jump", type=float, default=0.0,
                        help="residual steps 0, +J, 0, -J in turn, each a new frequency with its step")
    parser.add_argument("--jump-blocks", type=int, default=256, help="blocks from one jump to the next")
    parser.add_argument("--jump-gap", type=int, nargs=2, default=[1, 8],
                        help="shortest and longest gap from the flagged block on, blocks")
    parser.add_argument("--predict", choices=("spec", "last", "known"), default="spec",
                        help="prediction of blocks without an estimate: the rule of the spec, from the last "
                             "block's own angle, or from it with the true advance of the line")
    args = parser.parse_args()
    if args.predict == "known" and args.jump:
        parser.error("--predict known needs a fixed residual, without --jump")

    print("format invalid dfts bits errors steady after_gap predicted slip ideal slips losses ber")
    for dfts in args.dfts:
        for invalid in args.invalid:
            total = {}
            for seed in range(1, args.seeds + 1):
                for key, value in run(args, invalid, dfts, seed).items():
                    total[key] = total.get(key, 0) + value
            errors = sum(total[f"model_{label}"] for label in KINDS)
            ideal = sum(total[f"ideal_{label}"] for label in KINDS)
            print(f"{'16QAM' if args.format else 'QPSK'} {invalid:.2f} {dfts:.0e} {total['bits']} {errors} "
                  + " ".join(str(total[f"model_{label}"]) for label in KINDS)
                  + f" {ideal} {total['slips']} {total['losses']} {errors / total['bits']:.2e}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
