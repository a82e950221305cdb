#!/usr/bin/env python3
"""Check an mrd_fest testbench log against NumPy (doc/frequency.rst).

  check_fest.py LOG    exit 0 when every estimate in LOG passes
"""
import math
import sys

import numpy as np

FLOOR_RATIO = 16
FRAC = 14
TRUTH_CLEAN = 0.05   # bins, noise-free QPSK
TRUTH_NOISY = 1.0    # bins, 16QAM or noise


def rnd(v, f):
    return (v + (1 << (f - 1))) >> f


def fourth_power(re, im):
    a = re.astype(np.int64)
    b = im.astype(np.int64)
    c = rnd(a * a - b * b, 9)
    d = rnd(2 * a * b, 9)
    return c * c - d * d, 2 * c * d


def bit_reverse(m, n):
    return int(format(m, f"0{n}b")[::-1], 2)


TW_COS = np.array([int(math.floor(65536 * math.cos(2 * math.pi * e / 1024) + 0.5)) for e in range(512)])
TW_SIN = np.array([int(math.floor(65536 * math.sin(2 * math.pi * e / 1024) + 0.5)) for e in range(512)])


def fft_fixed(u, w, n):
    """The fixed-point FFT of the specification, bin k at index k."""
    N = 1 << n
    re = np.zeros(N, np.int64)
    im = np.zeros(N, np.int64)
    rev = np.array([bit_reverse(m, n) for m in range(N)])
    re[rev], im[rev] = u, w
    j = np.arange(N // 2)
    for s in range(1, n + 1):
        h = 1 << (s - 1)
        i0 = ((j >> (s - 1)) << s) + (j & (h - 1))
        i1 = i0 + h
        c, si = TW_COS[(j & (h - 1)) << (10 - s)], TW_SIN[(j & (h - 1)) << (10 - s)]
        tr = re[i1] * c + im[i1] * si
        ti = im[i1] * c - re[i1] * si
        ar, ai = (re[i0] + 1) << 16, (im[i0] + 1) << 16
        re[i0], im[i0], re[i1], im[i1] = (ar + tr) >> 17, (ai + ti) >> 17, (ar - tr) >> 17, (ai - ti) >> 17
    return re + 1j * im


def parse(path):
    estimates = []
    cur = None
    with open(path) as f:
        for line in f:
            w = line.split()
            if not w:
                continue
            if w[0] == "E":
                cur = {"id": int(w[1]), "n": int(w[2]), "par": int(w[3]), "f": float(w[4]),
                       "kind": w[5], "gaps": int(w[6]), "words": [], "pow": [], "bins": [],
                       "result": None}
                estimates.append(cur)
            elif w[0] == "W":
                cur["words"].append([int(v) for v in w[1:]])
            elif w[0] == "P":
                cur["pow"].append([int(v) for v in w[1:]])
            elif w[0] == "B":
                cur["bins"].append([int(v) for v in w[1:]])
            elif w[0] == "R":
                cur["result"] = [int(v) for v in w[1:]]
    return estimates


def captured(est):
    """The last N/PARALLEL valid words after the last invalid one."""
    n, par = est["n"], est["par"]
    words = (1 << n) // par
    run = []
    for w in est["words"]:
        run = run + [w[1:]] if w[0] else []
    if len(run) != words:
        return None
    data = np.array(run, dtype=np.int64)
    x = data[:, :2 * par].reshape(-1, 2)
    y = data[:, 2 * par:].reshape(-1, 2)
    return x, y


def peak_in_order(power, n):
    """Largest power, ties to the first of 0, N/2, 1, N/2+1, ..."""
    half = (1 << n) // 2
    best, bin_ = -1, 0
    for j in range(half):
        for k in (j, j + half):
            if power[k] > best:
                best, bin_ = power[k], k
    return bin_


def wrap(bins, N):
    """A difference of bins taken into [-N/2, N/2)."""
    return (bins + N / 2) % N - N / 2


def isqrt(v):
    return math.isqrt(int(v))


def side_sum(spec_x, spec_y, k):
    """Sum over both polarizations of Re[(A - C) conj(2B - A - C)], A, B, C the bins k-1, k, k+1."""
    N = len(spec_x)
    total = 0
    for spec in (spec_x, spec_y):
        a, b, c = spec[(k - 1) % N], spec[k], spec[(k + 1) % N]
        outer, curve = a - c, 2 * b - a - c
        total += outer.real * curve.real + outer.imag * curve.imag
    return total


def side_margin(spec_x, spec_y, k, err):
    """Largest change of side_sum when every bin moves by at most err."""
    N = len(spec_x)
    margin = 0.0
    for spec in (spec_x, spec_y):
        a, b, c = spec[(k - 1) % N], spec[k], spec[(k + 1) % N]
        margin += abs(a - c) * 4 * err + 2 * err * abs(2 * b - a - c) + 8 * err * err
    return margin


def signed_bin(k, N, right):
    """Bins above N/2 are negative, and N/2 itself goes by the side."""
    return k - N if k > N // 2 or (k == N // 2 and right) else k


def word_from(power, k, n, right):
    """NCO word from integer powers and the side, exactly as the specification."""
    N = 1 << n
    left_pow, right_pow = power[(k - 1) % N], power[(k + 1) % N]
    sign, q_pow = (1, right_pow) if right else (-1, left_pow)
    mk, mn = isqrt(power[k]), isqrt(q_pow)
    q = (mn << FRAC) // (mk + mn) if mk + mn else 0
    ks = signed_bin(k, N, right)
    v = (ks << FRAC) + sign * q
    return v if n == 8 else rnd(v, n - 8)


def check(est):
    errs = []
    n, N = est["n"], 1 << est["n"]
    res = est["result"]
    if res is None:
        return ["no result"], ""
    valid, freq, floor, peak_bin, cycles = res

    # Capture and fourth powers, bit exact
    cap = captured(est)
    if cap is None:
        return ["capture window not found in the word log"], ""
    x, y = cap
    ux, wx = fourth_power(x[:, 0], x[:, 1])
    uy, wy = fourth_power(y[:, 0], y[:, 1])
    pw = {}
    for a, xr, xi, yr, yi in est["pow"]:
        if a in pw:
            errs.append(f"FFT address {a} loaded twice")
        pw[a] = (xr, xi, yr, yi)
    if len(pw) != N:
        errs.append(f"{len(pw)} FFT inputs loaded, expected {N}")
    bad = 0
    for m in range(N):
        got = pw.get(bit_reverse(m, n))
        want = (ux[m], wx[m], uy[m], wy[m])
        if got is None or tuple(got) != tuple(int(v) for v in want):
            bad += 1
            if bad <= 3:
                errs.append(f"fourth power of symbol {m}: got {got}, expected {want}")
    if bad:
        errs.append(f"{bad} fourth powers differ")

    # Spectrum against NumPy
    ref_x = np.fft.fft(ux + 1j * wx) / N
    ref_y = np.fft.fft(uy + 1j * wy) / N
    got_x = np.zeros(N, complex)
    got_y = np.zeros(N, complex)
    seen = np.zeros(N, int)
    for k, xr, xi, yr, yi in est["bins"]:
        got_x[k], got_y[k] = xr + 1j * xi, yr + 1j * yi
        seen[k] += 1
    if not np.all(seen == 1):
        errs.append(f"last stage wrote {int(seen.sum())} bins, {int(np.sum(seen == 1))} of them once")
    exact_x, exact_y = fft_fixed(ux, wx, n), fft_fixed(uy, wy, n)
    off = int(np.sum(got_x != exact_x) + np.sum(got_y != exact_y))
    if off:
        errs.append(f"{off} bins differ from the fixed-point FFT of the specification")
    biggest = max(np.max(np.abs(ux + 1j * wx)), np.max(np.abs(uy + 1j * wy)))
    bound = n * (0.71 + 5.4e-6 * (biggest + n))
    err = max(np.max(np.abs(got_x - ref_x)), np.max(np.abs(got_y - ref_y)))
    if err > bound:
        errs.append(f"spectrum error {err:.2f} LSB above the bound {bound:.1f}")

    # Peak
    p_rtl = [int(got_x[k].real) ** 2 + int(got_x[k].imag) ** 2 + int(got_y[k].real) ** 2
             + int(got_y[k].imag) ** 2 for k in range(N)]
    p_ref = np.abs(ref_x) ** 2 + np.abs(ref_y) ** 2
    want_bin = peak_in_order(p_rtl, n)
    if peak_bin != want_bin:
        errs.append(f"peak bin {peak_bin}, the largest power is at {want_bin}")
    ref_bin = int(np.argmax(p_ref))
    mag_ref = np.sqrt(p_ref)
    slack = 2 * math.sqrt(2) * bound
    if mag_ref[peak_bin] < mag_ref[ref_bin] - slack:
        errs.append(f"peak bin {peak_bin}, NumPy's peak is {ref_bin}")
    same_peak = peak_bin == ref_bin

    # Floor, exact on the RTL powers and against NumPy away from the threshold
    total = sum(p_rtl)
    want_floor = p_rtl[peak_bin] * N <= FLOOR_RATIO * total
    if bool(floor) != want_floor:
        errs.append(f"floor {floor}, the rule gives {int(want_floor)}")
    ratio = p_ref[ref_bin] * N / p_ref.sum() if p_ref.sum() > 0 else 0.0
    if ratio > 1.1 * FLOOR_RATIO and floor:
        errs.append(f"discarded with a peak {ratio:.1f} times the mean")
    if ratio < 0.9 * FLOOR_RATIO and not floor:
        errs.append(f"accepted with a peak {ratio:.1f} times the mean")
    if est["kind"] == "floor" and not floor:
        errs.append("all-zero capture accepted")

    # Estimate time, which also shows one butterfly per cycle
    if est["gaps"] == 0:
        want_cycles = N // est["par"] + (n + 1) * N // 2 + 5 * n + 81
        if cycles != want_cycles:
            errs.append(f"result after {cycles} cycles, expected {want_cycles}")

    note = f"error {err:.2f} LSB, peak {peak_bin}{'' if same_peak else ' (NumPy ' + str(ref_bin) + ')'} ratio {ratio:.0f}"
    if floor:
        return errs, note + " floor"

    # Estimate: exact from the RTL spectrum, close to NumPy, close to the truth
    exact_x_int = [complex(int(v.real), int(v.imag)) for v in got_x]
    exact_y_int = [complex(int(v.real), int(v.imag)) for v in got_y]
    side_rtl = int(side_sum(exact_x_int, exact_y_int, peak_bin).real) >= 0
    want_word = word_from(p_rtl, peak_bin, n, side_rtl)
    if freq != want_word:
        errs.append(f"NCO word {freq}, the rule on the RTL spectrum gives {want_word}")
    if abs(freq) > 1 << 21:
        errs.append(f"NCO word {freq} outside the range of 1/8 turn per symbol")
    scale = 1 << (22 - n)
    got_bins = freq / scale
    left, right = p_ref[(ref_bin - 1) % N], p_ref[(ref_bin + 1) % N]
    side_ref = side_sum(ref_x, ref_y, ref_bin)
    nb = right if side_ref >= 0 else left
    sign = 1 if side_ref >= 0 else -1
    mk, mn = math.sqrt(p_ref[ref_bin]), math.sqrt(nb)
    ks = signed_bin(ref_bin, N, side_ref >= 0)
    ref_bins = ks + sign * mn / (mk + mn)
    tol = (math.sqrt(2) * bound + 1) / (mk + mn) + 2.0 ** (1 - FRAC) + 2.0 / scale
    if abs(side_ref) <= side_margin(ref_x, ref_y, ref_bin, bound):
        tol += 2 * max(math.sqrt(left), math.sqrt(right)) / (mk + min(math.sqrt(left), math.sqrt(right)))
    if same_peak and abs(wrap(got_bins - ref_bins, N)) > tol:
        errs.append(f"estimate {got_bins:.4f} bins, NumPy {ref_bins:.4f} (tolerance {tol:.4f})")

    # Against the truth, which only a tone within the limit of an edge may alias
    truth = est["f"] * 4 * N
    limit = {"clean": TRUTH_CLEAN, "noisy": TRUTH_NOISY}.get(est["kind"])
    miss = got_bins - truth
    if N / 2 - abs(truth) <= (limit or 0.0):
        miss = wrap(miss, N)
    if limit is not None and abs(miss) > limit:
        errs.append(f"estimate {got_bins:.4f} bins, true offset {truth:.4f} (limit {limit})")

    # The same spectrum with the side of the larger neighbour power, for comparison
    power_side = p_rtl[(peak_bin + 1) % N] >= p_rtl[(peak_bin - 1) % N]
    power_bins = word_from(p_rtl, peak_bin, n, power_side) / scale
    est["miss"] = miss
    est["power_miss"] = wrap(power_bins - truth, N)
    return errs, note + f" miss {miss:+.4f} bin, {cycles} cycles"


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    estimates = parse(sys.argv[1])
    if not estimates:
        print("check_fest: no estimates in the log")
        return 1
    failed = 0
    for est in estimates:
        errs, note = check(est)
        tag = f"estimate {est['id']} N={1 << est['n']} f={est['f']:+.6f} {est['kind']}"
        if errs:
            failed += 1
            print(f"check_fest: FAIL {tag}: " + "; ".join(errs))
        else:
            print(f"check_fest: ok   {tag}: {note}")
    print(f"check_fest: {len(estimates) - failed} of {len(estimates)} estimates pass")

    # The side rule must do at least as well as the larger neighbour power,
    # up to the rounding of the word
    misses = [(e["miss"], e["power_miss"]) for e in estimates if "miss" in e and e["kind"] in ("clean", "noisy")]
    if misses:
        rms = math.sqrt(sum(m * m for m, _ in misses) / len(misses))
        rms_power = math.sqrt(sum(p * p for _, p in misses) / len(misses))
        worst = max(abs(m) for m, _ in misses)
        worst_power = max(abs(p) for _, p in misses)
        print(f"check_fest: miss rms {rms:.4f} worst {worst:.4f} bin, "
              f"with the larger neighbour power rms {rms_power:.4f} worst {worst_power:.4f}")
        if rms > rms_power + 2.0 ** (1 - FRAC) + 2.0 ** (9 - 22):
            print("check_fest: FAIL the side rule misses more than the larger neighbour power")
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
