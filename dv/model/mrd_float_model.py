#!/usr/bin/env python3
"""Floating-point model of the carrier recovery and pilot logic, from the carrier-recovery input to the decisions."""
import argparse
import math
import sys
from collections import deque

import numpy as np

BLOCK_LEN = 64
FRAME_BLOCKS = 64
QAM_S = 64.0
QPSK_LEVEL = math.sqrt(5.0) * QAM_S
R2_MID_LO = ((math.sqrt(2.0) + math.sqrt(10.0)) / 2.0 * QAM_S) ** 2
R2_MID_HI = ((math.sqrt(10.0) + math.sqrt(18.0)) / 2.0 * QAM_S) ** 2
RING_INNER, RING_MIDDLE, RING_OUTER = 0, 1, 2
# Mean power of the ring that normalizes a fourth power
RING_POWER = {RING_INNER: 2.0 * QAM_S**2, RING_OUTER: 18.0 * QAM_S**2}
QPSK_POWER = 10.0 * QAM_S**2
ANGLE_UNIT = 2.0 * math.pi / 65536.0
VOTE_LEN = 1023
# ADV_LOG2_MAX of rtl/common/mrd_pkg.sv
ADV_LOG2_MAX = 8
# NCO frequency change per block beyond which the advance restarts from one pair, turns per symbol
FREQ_FAR = 8192.0 / 2**22
WORD_LEN = 16
SLIP_CONFIRM = 8
FRAME_MISS_LIMIT = 6
SEARCH_BLOCKS = 256
SEARCH_MIN = 128
HUNT_LIMIT = 256
# Cycles from the carrier-recovery input to the pilot input, lat_cr of rtl/common/mrd_pkg.sv
LAT_SBPS = 30
LAT_UNWRAP = 6
START_WORD = (0xF37408A7, 0x7812D65B)
ANNOUNCE_WORD = (0xA8E5C9B0, 0x16CE1986)


class BlockConfig:
    """Committed carrier-recovery settings of one block, from the packed mrd_cr_cfg_t."""

    def __init__(self, word):
        self.format = (word >> 29) & 1
        self.joint_pol = (word >> 28) & 1
        self.stages = (word >> 25) & 7
        self.window = 8 << ((word >> 23) & 3)
        self.avg_log2 = (word >> 19) & 15
        self.ring_l = (word >> 16) & 7
        self.sections = 1 << ((word >> 13) & 7)
        self.deadzone = (word & 0x1FFF) * ANGLE_UNIT


def word_quadrants(word):
    return [(word >> (2 * i)) & 3 for i in range(WORD_LEN)]


def ring_of(z):
    r2 = z.real**2 + z.imag**2
    return np.where(r2 < R2_MID_LO, RING_INNER, np.where(r2 >= R2_MID_HI, RING_OUTER, RING_MIDDLE))


# Decisions inside SBPS
def sbps_decide(u, ring, qam16):
    if not qam16:
        return np.where(u.real >= 0, QPSK_LEVEL, -QPSK_LEVEL) + 1j * np.where(u.imag >= 0, QPSK_LEVEL, -QPSK_LEVEL)
    outer = 3.0 * QAM_S

    def level(v):
        return np.where(v >= 2 * QAM_S, outer, np.where(v >= 0, QAM_S, np.where(v >= -2 * QAM_S, -QAM_S, -outer)))

    dre = level(u.real)
    dim = level(u.imag)
    corner = (np.abs(dre) == outer) & (np.abs(dim) == outer)
    move_im = corner & (np.abs(u.real) >= np.abs(u.imag))
    move_re = corner & ~move_im
    dim = np.where(move_im, np.sign(dim) * QAM_S, dim)
    dre = np.where(move_re, np.sign(dre) * QAM_S, dre)
    is_outer = ring == RING_OUTER
    dre = np.where(is_outer, np.where(u.real >= 0, outer, -outer), dre)
    dim = np.where(is_outer, np.where(u.imag >= 0, outer, -outer), dim)
    return dre + 1j * dim


def sbps(windows, cfg):
    """Block angles of one block position; windows has shape (pols, blocks, W)."""
    qam16 = cfg.format == 1
    ring = ring_of(windows)
    qualifying = ring != RING_MIDDLE
    has_qualifying = qualifying.any(axis=2, keepdims=True)
    coarse_set = np.where(has_qualifying, qualifying, True) if qam16 else np.ones_like(qualifying)
    z = windows.astype(np.complex128)
    angle = np.zeros(windows.shape[:2])
    for m in range(1, cfg.stages + 1):
        test = math.pi / 2 ** (m + 2)
        cost_set = coarse_set if (qam16 and m <= 2) else np.ones_like(qualifying)
        rotated = []
        costs = []
        for sigma in (1.0, -1.0):
            u = z * np.exp(-1j * sigma * test)
            d = sbps_decide(u, ring, qam16)
            cost = (np.abs(u.real - d.real) + np.abs(u.imag - d.imag)) * cost_set
            rotated.append(u)
            costs.append(cost.sum(axis=2))
        if cfg.joint_pol:
            costs = [c.sum(axis=0, keepdims=True).repeat(z.shape[0], axis=0) for c in costs]
        positive = costs[0] <= costs[1]
        z = np.where(positive[:, :, None], rotated[0], rotated[1])
        angle += np.where(positive, test, -test)
    return angle


def fourth_power(z, ring, qam16):
    power = QPSK_POWER if not qam16 else RING_POWER.get(ring, None)
    u = z * z / power
    return u * u


class SpreadState:
    def __init__(self):
        self.clear()

    def clear(self):
        self.samples = deque()
        self.total = 0j
        self.votes = deque()
        self.vote_sum = 0


def edge_symbols(block, cfg):
    """Head, tail and middle symbols of one block of one polarization (None where missing)."""
    if cfg.format == 0:
        return block[0], block[63], block[32]
    ring = ring_of(block)
    ring_l = cfg.ring_l

    def pick(indices):
        for i in indices:
            if ring[i] != RING_MIDDLE:
                return block[i]
        return None

    return (pick(range(0, ring_l)), pick(range(63, 63 - ring_l, -1)), pick(range(32, 32 + ring_l)))


def spread(blocks, valid, clear, cfgs):
    """Spread and tracking spread of every block of one polarization, radians."""
    state = SpreadState()
    theta = np.zeros(len(blocks))
    track = np.zeros(len(blocks))
    last_avg = None
    for b, block in enumerate(blocks):
        cfg = cfgs[b]
        if clear[b] or last_avg is None or cfg.avg_log2 != last_avg:
            state.clear()
        last_avg = cfg.avg_log2
        length = 1 << cfg.avg_log2
        if valid[b]:
            head, tail, mid = edge_symbols(block, cfg)
            qam16 = cfg.format == 1
            vh = None if head is None else fourth_power(head, int(ring_of(np.array(head))), qam16)
            vt = None if tail is None else fourth_power(tail, int(ring_of(np.array(tail))), qam16)
            if vh is not None and vt is not None:
                sample = vh * np.conj(vt)
                state.samples.append(sample)
                state.total += sample
                if len(state.samples) > length:
                    state.total -= state.samples.popleft()

            # Head sample, then tail sample
            if mid is not None:
                vm = fourth_power(mid, int(ring_of(np.array(mid))), qam16)
                for vote in (None if vh is None else (vm * np.conj(vh)).imag,
                             None if vt is None else (vt * np.conj(vm)).imag):
                    if vote is None:
                        continue
                    vote = 1 if vote >= 0 else -1
                    state.votes.append(vote)
                    state.vote_sum += vote
                    if len(state.votes) > VOTE_LEN:
                        state.vote_sum -= state.votes.popleft()
        if len(state.samples) < length:
            continue
        size = abs(state.total)
        cosine = 1.0 if size == 0.0 else min(1.0, max(-1.0, state.total.real / size))
        magnitude = math.acos(cosine) / 4.0
        signed = magnitude if state.vote_sum >= 0 else -magnitude
        # An empty vote has no sign for the unwrapper to follow
        if state.votes:
            track[b] = signed
        if magnitude >= cfg.deadzone:
            theta[b] = signed
    return theta, track


def wrap_quarter(v):
    return (v + math.pi / 4) % (math.pi / 2) - math.pi / 4


def unwrap(phi, theta, track, valid, clear, blocks, cfgs, freq_step=None, freq_far=None, from_last=False,
           fixed_advance=None):
    """Compensated symbols of one polarization and the quadrant count of every block.

    freq_step is the NCO's change of rotation per block at each flag, radians,
    and freq_far whether the advance restarts from one pair there. The last
    two change the prediction for studies only: from_last predicts a block
    right after one with an estimate from that block's own angle, and
    fixed_advance replaces the advance of every prediction (radians per block).
    """
    nblocks = len(blocks)
    freq_step = np.zeros(nblocks) if freq_step is None else freq_step
    freq_far = np.zeros(nblocks, dtype=bool) if freq_far is None else freq_far
    out = np.empty_like(blocks)
    quadrants = np.zeros(nblocks, dtype=int)
    quarter = math.pi / 2
    history = track_prev = 0.0
    advance = phi_last = batch_sum = 0.0
    batch_count = batch_log2 = 0
    pair = False
    before = False
    k = 0
    for b in range(nblocks):
        # New frequency: the advance moves by the NCO step, and by half of it
        # for the flagged block, whose step from the block before is half at
        # the old frequency. Only a far flag drops the open batch.
        own_advance = advance
        if clear[b]:
            own_advance = wrap_quarter(advance - freq_step[b] / 2.0)
            advance = wrap_quarter(advance - freq_step[b])
            pair = False
            if freq_far[b]:
                batch_sum = 0.0
                batch_count = 0
                batch_log2 = 0

        if valid[b]:
            d2 = 2.0 * (history - phi[b])
            if track[b] != 0.0:
                d2 += track_prev + track[b]
            elif batch_log2 >= 2:
                d2 += 2.0 * own_advance
            step = 1 if d2 > quarter else -1 if d2 < -quarter else 0
            history = phi[b] + (d2 - 2.0 * quarter * step) / 4.0 if track[b] != 0.0 else phi[b]
            angle = phi[b]
        else:
            base = phi[b - 1] if from_last and before else history
            a = base + (own_advance if fixed_advance is None else fixed_advance)
            step = 1 if a >= quarter / 2 else -1 if a < -quarter / 2 else 0
            history = a - quarter * step
            angle = history

        # Batch mean of the step less the advance over consecutive estimates
        if valid[b]:
            if pair:
                batch_sum += wrap_quarter(phi[b] - phi_last - advance)
                batch_count += 1
                if batch_count == 1 << batch_log2:
                    advance = wrap_quarter(advance + batch_sum / batch_count)
                    batch_sum = 0.0
                    batch_count = 0
                    batch_log2 = min(batch_log2 + 1, ADV_LOG2_MAX)
            phi_last = phi[b]
            pair = True
        else:
            pair = False
        before = bool(valid[b])

        k = (k + step) % 4
        track_prev = track[b]
        quadrants[b] = k
        sections = cfgs[b].sections
        span = BLOCK_LEN // sections
        section = np.arange(BLOCK_LEN) // span
        alpha = angle + theta[b] * (2 * section + 1 - sections) / (2 * sections)
        out[b] = blocks[b] * np.exp(-1j * (alpha + k * quarter))
    return out, quadrants


def carrier_recovery(x, y, word_valid, freq_new, cfg_words, parallel, freq_change=None, from_last=False,
                     fixed_advance=None):
    """Compensated symbols of both polarizations; inputs are per symbol and per word.

    freq_change is the NCO frequency change (turns per symbol) that each word's
    flag carries. A dump has none, so its flags count as far changes. from_last
    and fixed_advance go to unwrap.
    """
    nblocks = len(x) // BLOCK_LEN
    words_per_block = max(1, BLOCK_LEN // parallel)
    blocks_per_word = max(1, parallel // BLOCK_LEN)
    symbols = np.stack([x[: nblocks * BLOCK_LEN], y[: nblocks * BLOCK_LEN]]).reshape(2, nblocks, BLOCK_LEN)

    # Block validity, new-frequency flag and settings from the words that carry each block
    if words_per_block > 1:
        nwords = nblocks * words_per_block
        valid = word_valid[:nwords].reshape(nblocks, words_per_block).all(axis=1)
        clear = (freq_new[:nwords, 0].reshape(nblocks, words_per_block)[:, 0]) != 0
        cfg_codes = cfg_words[:nwords, 0].reshape(nblocks, words_per_block)[:, 0]
        block_word = np.arange(nblocks) * words_per_block
    else:
        valid = np.repeat(word_valid, blocks_per_word)[:nblocks]
        clear = freq_new[:, :blocks_per_word].reshape(-1)[:nblocks] != 0
        cfg_codes = cfg_words[:, :blocks_per_word].reshape(-1)[:nblocks]
        block_word = np.arange(nblocks) // blocks_per_word
    if freq_change is None:
        freq_step = np.zeros(nblocks)
        freq_far = clear.copy()
    else:
        change = np.asarray(freq_change, dtype=float)[block_word] * clear
        freq_step = 2.0 * math.pi * BLOCK_LEN * change
        freq_far = clear & ((change < -FREQ_FAR) | (change >= FREQ_FAR))
    cache = {}
    cfgs = []
    for code in cfg_codes:
        code = int(code)
        if code not in cache:
            cache[code] = BlockConfig(code)
        cfgs.append(cache[code])

    # SBPS per group of blocks with one setting
    phi = np.zeros((2, nblocks))
    for code, cfg in cache.items():
        index = np.nonzero(cfg_codes == code)[0]
        first = 32 - cfg.window // 2
        windows = symbols[:, index, first : first + cfg.window]
        phi[:, index] = sbps(windows, cfg)

    out = np.empty_like(symbols)
    quadrants = np.zeros((2, nblocks), dtype=int)
    thetas = np.zeros((2, nblocks))
    for p in range(2):
        thetas[p], track = spread(symbols[p], valid, clear, cfgs)
        out[p], quadrants[p] = unwrap(phi[p], thetas[p], track, valid, clear, symbols[p], cfgs, freq_step, freq_far,
                                         from_last, fixed_advance)
    formats = np.array([cfg.format for cfg in cfgs])
    return out.reshape(2, -1), np.repeat(formats, BLOCK_LEN), phi, thetas, quadrants


def slice_symbols(y, qam16):
    """Decided points in units of S (levels +-1, +-3, or +-1 for QPSK) and raw quadrants."""
    re = y.real
    im = y.imag
    if qam16:
        thr = 2 * QAM_S
        dre = np.where(re >= thr, 3, np.where(re >= 0, 1, np.where(re >= -thr, -1, -3)))
        dim = np.where(im >= thr, 3, np.where(im >= 0, 1, np.where(im >= -thr, -1, -3)))
    else:
        dre = np.where(re >= 0, 1, -1)
        dim = np.where(im >= 0, 1, -1)
    quadrant = np.where(dre > 0, np.where(dim > 0, 0, 3), np.where(dim > 0, 1, 2))
    return dre, dim, quadrant


def rotate_decision(dre, dim, c):
    """Multiply decided points by exp(-j c pi/2)."""
    for turn in range(1, 4):
        sel = c == turn
        for _ in range(turn):
            dre_sel, dim_sel = dim[sel], -dre[sel]
            dre[sel], dim[sel] = dre_sel, dim_sel
    return dre, dim


def nibble_of(dre, dim, qam16):
    """Line bits of decided points, as the transmitter maps them."""
    if qam16:
        return ((dre < 0).astype(int) << 3) | ((np.abs(dre) == 1).astype(int) << 2) | ((dim < 0).astype(int) << 1) | (np.abs(dim) == 1).astype(int)
    return ((dre < 0).astype(int) << 1) | (dim < 0).astype(int)


class PilotTracker:
    """Acquisition, quadrant correction and slips of one output, over its pilot slot."""

    def __init__(self):
        self.words = [word_quadrants(w) for w in START_WORD]
        self.announce_words = [word_quadrants(w) for w in ANNOUNCE_WORD]
        self.diffs = [[(w[i] - w[i - 1]) % 4 for i in range(1, WORD_LEN)] for w in self.words]
        self.c = 0
        self.pol = None
        self.slips = 0
        self.pilot_errors = 0
        self.frame_losses = 0
        self.searches = 0
        self.locks = 0
        self.search(0)

    def search(self, first_block):
        """SEARCH over the 256 blocks from first_block on; the correction is kept."""
        self.state = "SEARCH"
        self.searches += 1
        self.search_first = first_block
        self.counts = np.zeros(BLOCK_LEN, dtype=np.int64)
        self.slot = None
        self.history = deque(maxlen=WORD_LEN)
        self.run_c = None
        self.run_len = 0
        self.misses = 0

    def hunt(self):
        self.state = "HUNT"
        self.hunt_pilots = 0

    def search_block(self, block, same):
        """Counts of one block; same holds the 64 comparisons with the block before."""
        if self.state != "SEARCH" or block < self.search_first:
            return
        self.counts += same
        if block == self.search_first + SEARCH_BLOCKS - 1:
            winner = int(np.argmax(self.counts))
            if self.counts[winner] >= SEARCH_MIN:
                self.slot = winner
                self.hunt()
            else:
                self.search(block + 1)

    def start_word_found(self, pol):
        if len(self.history) < WORD_LEN or any(q is None for q in self.history):
            return False
        q = list(self.history)
        return all((q[i] - q[i - 1]) % 4 == self.diffs[pol][i - 1] for i in range(1, WORD_LEN))

    def close_run(self):
        self.pilot_errors += self.run_len
        self.run_c = None
        self.run_len = 0

    def pilot(self, q, valid, block):
        """One pilot with raw quadrant q; returns True when it loses the frame."""
        if self.state == "HUNT":
            self.history.append(q if valid else None)
            self.hunt_pilots += 1
            found = [pol for pol in range(2) if self.start_word_found(pol)]
            if found:
                self.pol = found[0]
                self.c = (q - self.words[self.pol][WORD_LEN - 1]) % 4
                self.state = "CONFIRM"
                self.index = WORD_LEN - 1
            elif self.hunt_pilots >= HUNT_LIMIT:
                self.search(block + 1)
            return False

        if self.state == "CONFIRM":
            self.history.append(q if valid else None)
            self.index = (self.index + 1) % FRAME_BLOCKS
            if self.index == WORD_LEN - 1:
                if self.start_word_found(self.pol):
                    self.state = "FRAMED"
                    self.locks += 1
                    self.misses = 0
                    self.frame_pilots = []
                else:
                    self.hunt()
            return False

        self.index = (self.index + 1) % FRAME_BLOCKS
        j = self.index
        if j < WORD_LEN:
            self.frame_pilots.append(None if not valid else (q - self.c) % 4)
            return j == WORD_LEN - 1 and self.start_word_missed()
        if not valid:
            return False
        if (q - self.c) % 4 == 0:
            self.close_run()
        else:
            if self.run_c == q:
                self.run_len += 1
            else:
                self.close_run()
                self.run_c = q
                self.run_len = 1
            if self.run_len >= SLIP_CONFIRM:
                self.c = q
                self.slips += 1
                self.run_c = None
                self.run_len = 0
        return False

    def start_word_missed(self):
        """Start-word check after pilot 15; True on the missed word that loses the frame."""
        corrected = self.frame_pilots
        self.frame_pilots = []

        def mismatches(word):
            return sum(1 for got, want in zip(corrected, word) if got is not None and got != want)

        if mismatches(self.words[self.pol]) <= 1 or mismatches(self.announce_words[self.pol]) <= 1:
            self.misses = 0
            return False
        self.misses += 1
        return self.misses >= FRAME_MISS_LIMIT


def lat_cr(parallel):
    return max(1, BLOCK_LEN // parallel) - 1 + LAT_SBPS + LAT_UNWRAP


def decide(out, formats, word_valid_sym, tags, first=0):
    """Corrected line bits of both outputs and their pilot trackers.

    The pilot logic finds its slot by the search of doc/pilot.rst, so tags only
    tell, for the report, whether each slot it took carries the pilots. first is
    the count n at the pilot input of symbol 0, which places the 64-symbol
    blocks. The symbols before it are taken as invalid.
    """
    n = out.shape[1]
    total = -(-(first + n) // BLOCK_LEN) * BLOCK_LEN
    blocks = total // BLOCK_LEN
    valid = np.zeros(total, dtype=bool)
    valid[first:first + n] = word_valid_sym[:n]
    qam16 = formats.astype(bool)[:n]

    levels, quadrants, same = [], [], []
    for p in range(2):
        dre_q, dim_q, quad_q = slice_symbols(out[p], False)
        dre_m, dim_m, quad_m = slice_symbols(out[p], True)
        dre = np.where(qam16, dre_m, dre_q)
        dim = np.where(qam16, dim_m, dim_q)
        levels.append((dre, dim))
        quad = np.zeros(total, dtype=int)
        quad[first:first + n] = np.where(qam16, quad_m, quad_q)
        quadrants.append(quad)

        # Both axes' levels in the format of each symbol, against the symbol 64 before
        code = np.full(total, -1, dtype=int)
        code[first:first + n] = qam16 * 64 + (dre + 3) * 8 + (dim + 3)
        equal = np.zeros(total, dtype=bool)
        equal[BLOCK_LEN:] = valid[BLOCK_LEN:] & valid[:-BLOCK_LEN] & (code[BLOCK_LEN:] == code[:-BLOCK_LEN])
        same.append(equal.reshape(blocks, BLOCK_LEN).astype(np.int64))

    trackers = [PilotTracker(), PilotTracker()]
    changes = [[(0, 0)], [(0, 0)]]
    wrong_slots = [0, 0]
    for block in range(blocks):
        # Pilots in symbol order, both outputs at one symbol before a loss takes effect
        slots = sorted({t.slot for t in trackers if t.state != "SEARCH"})
        for slot in slots:
            at = block * BLOCK_LEN + slot
            lost = False
            for p, t in enumerate(trackers):
                if t.state == "SEARCH" or t.slot != slot:
                    continue
                before = t.c
                if t.pilot(int(quadrants[p][at]), bool(valid[at]), block):
                    t.frame_losses += 1
                    lost = True
                if t.c != before:
                    changes[p].append((at + 1, t.c))
            if lost:
                for p, t in enumerate(trackers):
                    t.c = 0
                    t.search(block + 1)
                    changes[p].append((at + 1, 0))
        for p, t in enumerate(trackers):
            was = t.state
            t.search_block(block, same[p][block])
            if was == "SEARCH" and t.state == "HUNT" and tags is not None:
                i = (block + 1) * BLOCK_LEN + t.slot - first
                if 0 <= i < n and not (tags[p]["sent"][i] and tags[p]["pos"][i] % BLOCK_LEN == 0):
                    wrong_slots[p] += 1

    nibbles = np.zeros(out.shape, dtype=int)
    symbol = np.arange(first, first + n)
    for p, t in enumerate(trackers):
        starts = np.array([c[0] for c in changes[p]])
        values = np.array([c[1] for c in changes[p]])
        correction = values[np.searchsorted(starts, symbol, side="right") - 1]
        dre, dim = rotate_decision(levels[p][0].copy(), levels[p][1].copy(), correction)
        nibbles[p] = np.where(qam16, nibble_of(dre, dim, True), nibble_of(dre, dim, False))
        t.wrong_slots = wrong_slots[p]
    return nibbles, trackers


def popcount4(v):
    return (v & 1) + ((v >> 1) & 1) + ((v >> 2) & 1) + ((v >> 3) & 1)


def read_dump(path, parallel):
    """Words of the carrier-recovery input and the transmitted tags, from the testbench dump."""
    raw = np.fromfile(path, dtype=np.uint8)
    line_len = 18 + 22 * parallel + 1
    if raw.size == 0 or raw.size % line_len != 0:
        raise ValueError(f"{path}: {raw.size} bytes, not whole lines of {line_len}")
    lines = raw.reshape(-1, line_len)[:, :-1]
    lut = np.full(256, 255, dtype=np.uint8)
    for i, ch in enumerate(b"0123456789abcdef"):
        lut[ch] = i
    lut[ord("x")] = lut[ord("z")] = 255
    hexd = lut[lines]
    if (hexd == 255).any():
        raise ValueError(f"{path}: unknown or X digits in the dump")

    def field(start, width):
        value = np.zeros(hexd.shape[:-1] if hexd.ndim > 1 else (), dtype=np.int64)
        for i in range(width):
            value = (value << 4) | hexd[..., start + i].astype(np.int64)
        return value

    word_valid = (hexd[:, 0] & 1).astype(bool)
    freq_new = np.stack([(hexd[:, 1].astype(np.int64) >> b) & 1 for b in range(2)], axis=1)
    cfg_words = np.stack([field(2 + 8 * b, 8) for b in range(2)], axis=1)
    slots = hexd[:, 18:].reshape(len(lines), parallel, 22)

    def signed12(v):
        return np.where(v >= 2048, v - 4096, v)

    def slot_field(start, width):
        value = np.zeros(slots.shape[:2], dtype=np.int64)
        for i in range(width):
            value = (value << 4) | slots[:, :, start + i].astype(np.int64)
        return value.reshape(-1)

    x = signed12(slot_field(0, 3)) + 1j * signed12(slot_field(3, 3))
    y = signed12(slot_field(6, 3)) + 1j * signed12(slot_field(9, 3))
    tags = []
    for p in range(2):
        base = 12 + 5 * p
        head = slot_field(base, 1)
        tags.append({
            "sent": (head & 1).astype(bool),
            "format": (head >> 3) & 1,
            "pos": slot_field(base + 1, 3),
            "nibble": slot_field(base + 4, 1),
        })
    return word_valid, freq_new, cfg_words, x, y, tags


def run(path, parallel, first_line, last_line):
    word_valid, freq_new, cfg_words, x, y, tags = read_dump(path, parallel)
    out, formats, phi, thetas, quadrants = carrier_recovery(x, y, word_valid, freq_new, cfg_words, parallel)
    n = out.shape[1]
    word_valid_sym = np.repeat(word_valid, parallel)[:n]
    # The dump starts with the word at the carrier-recovery input at the release of
    # i_rst_n, which reaches the pilot input lat_cr cycles after the count starts there
    nibbles, trackers = decide(out, formats, word_valid_sym, tags, lat_cr(parallel) * parallel)

    # Data symbols inside the window the FEC checker compared
    line = np.arange(n) // parallel
    window = (line >= first_line) & (line <= last_line)
    bits = errors = symbols = 0
    for p in range(2):
        sent = tags[p]["sent"][:n]
        data = window & sent & (tags[p]["pos"][:n] % BLOCK_LEN != 0)
        qam16 = tags[p]["format"][:n][data].astype(bool)
        diff = nibbles[p][data] ^ tags[p]["nibble"][:n][data]
        errors += int(popcount4(diff).sum())
        bits += int(np.where(qam16, 4, 2).sum())
        symbols += int(data.sum())
    return {
        "bits": bits,
        "errors": errors,
        "symbols": symbols // 2,
        "slips": sum(t.slips for t in trackers),
        "frame_losses": sum(t.frame_losses for t in trackers),
        "searches": sum(t.searches for t in trackers),
        "wrong_slots": sum(t.wrong_slots for t in trackers),
        "framed": all(t.state == "FRAMED" for t in trackers),
        "spread_mean": float(np.mean(thetas[:, -min(1024, thetas.shape[1]):])),
    }


def check_pilot_logic(seed=1):
    """Pilot logic on clean QPSK frames turned by a quarter: acquisition, then a loss of frame on X.

    Returns the list of failures, empty when the model follows doc/pilot.rst.
    """
    rng = np.random.default_rng(seed)
    frame_len = FRAME_BLOCKS * BLOCK_LEN
    n = 24 * frame_len
    slot, turn, first = 37, 1, 16
    pilot_slot = (slot + first) % BLOCK_LEN
    level = QPSK_LEVEL / math.sqrt(2.0)
    out = np.zeros((2, n), dtype=complex)
    tags = []
    pos = (np.arange(n) - slot) % frame_len
    pilot = pos % BLOCK_LEN == 0
    index = pos // BLOCK_LEN
    for p in range(2):
        quadrant = rng.integers(0, 4, n)
        start = np.array(word_quadrants(START_WORD[p]))
        quadrant = np.where(pilot, np.where(index < WORD_LEN, start[np.minimum(index, WORD_LEN - 1)], 0), quadrant)
        nibble = np.array([0, 2, 3, 1])[quadrant]
        out[p] = level * (1 + 1j) * 1j ** ((quadrant + turn) % 4)
        tags.append({"sent": np.ones(n, bool), "format": np.zeros(n, int), "pos": pos, "nibble": nibble})

    # Pilots 3 to 9 of six start words of X turned by a quarter: the sixth miss loses the frame
    spoiled = [f for f in range(10, 16)]
    for f in spoiled:
        at = f * frame_len + slot + np.arange(3, 10) * BLOCK_LEN
        out[0][at] *= 1j
    loss_at = spoiled[-1] * frame_len + slot + (WORD_LEN - 1) * BLOCK_LEN

    nibbles, trackers = decide(out, np.zeros(n, int), np.ones(n, bool), tags, first)
    failures = []
    if [t.frame_losses for t in trackers] != [1, 0]:
        failures.append(f"frame losses X {trackers[0].frame_losses}, Y {trackers[1].frame_losses}, expected 1 and 0")
    if [t.searches for t in trackers] != [2, 2]:
        failures.append(f"searches X {trackers[0].searches}, Y {trackers[1].searches}, expected 2 each")
    if any(t.state != "FRAMED" or t.slot != pilot_slot or t.c != turn or t.wrong_slots for t in trackers):
        failures.append("not framed again at slot {} with correction {}: {}".format(
            slot, turn, [(t.state, t.slot, t.c, t.wrong_slots) for t in trackers]))
    data = ~pilot
    for p in range(2):
        errors = nibbles[p] != tags[p]["nibble"]
        # c = 0 from the symbol after the loss until the next start word is found
        cleared = data[loss_at + 1:loss_at + 1 + frame_len]
        if not errors[loss_at + 1:loss_at + 1 + frame_len][cleared].all():
            failures.append(f"output {p}: correction kept after the loss of frame")
        if errors[-frame_len:][data[-frame_len:]].any():
            failures.append(f"output {p}: errors in the last frame")
        if errors[5 * frame_len:10 * frame_len][data[5 * frame_len:10 * frame_len]].any():
            failures.append(f"output {p}: errors between acquisition and the spoiled start words")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", nargs="?")
    parser.add_argument("--parallel", type=int)
    parser.add_argument("--first", type=int, help="first dump line in the compared window")
    parser.add_argument("--last", type=int, help="last dump line in the compared window")
    parser.add_argument("--check", action="store_true", help="check the pilot logic on a synthetic line")
    args = parser.parse_args()
    if args.check:
        failures = check_pilot_logic()
        for f in failures:
            print(f"FAIL {f}")
        print("pilot logic check:", "FAILED" if failures else "passed")
        return 1 if failures else 0
    if args.dump is None or args.parallel is None or args.first is None or args.last is None:
        parser.error("a dump needs --parallel, --first and --last")
    result = run(args.dump, args.parallel, args.first, args.last)
    ber = result["errors"] / result["bits"] if result["bits"] else float("nan")
    print(" ".join(f"{k}={v}" for k, v in result.items()), f"ber={ber:.4e}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
