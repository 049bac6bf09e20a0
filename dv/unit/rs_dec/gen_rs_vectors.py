#!/usr/bin/env python3
import argparse
import os
import random
import sys

import galois
import numpy as np
import reedsolo

GF = galois.GF(2**8, irreducible_poly=0x11D)
N = 128
FEC_T = {0: 0, 1: 4, 2: 8}
FT_IDLE = 0
FT_PAYLOAD = 1
CODES = {t: galois.ReedSolomon(255, 255 - 2 * t, field=GF) for t in (4, 8)}
CODECS = {t: reedsolo.RSCodec(2 * t, nsize=255, fcr=1, prim=0x11D, generator=2, c_exp=8) for t in (4, 8)}


EXP = [0] * 512
LOG = [0] * 256
_acc = 1
for _e in range(255):
    EXP[_e] = _acc
    LOG[_acc] = _e
    _acc = (_acc << 1) ^ (0x11D if _acc & 0x80 else 0)
for _e in range(255, 512):
    EXP[_e] = EXP[_e - 255]


def syndromes(word, t):
    """S_j = r(alpha^j), j = 1..2t, first symbol highest degree."""
    out = []
    for j in range(1, 2 * t + 1):
        acc = 0
        for i, sym in enumerate(word):
            if sym:
                acc ^= EXP[(LOG[sym] + j * (N - 1 - i)) % 255]
        out.append(acc)
    return out


def encode_all(flits):
    """Systematic shortened codewords from galois, each checked against reedsolo."""
    for t in (4, 8):
        group = [f for f in flits if f.t == t]
        if not group:
            continue
        k = N - 2 * t
        msgs = [w[:k] for f in group for w in split(f.payload)]
        words = CODES[t].encode(GF(np.array(msgs))).tolist()
        for i, flit in enumerate(group):
            for c in (0, 1):
                if list(CODECS[t].encode(bytearray(msgs[2 * i + c]))) != words[2 * i + c]:
                    sys.exit("galois and reedsolo disagree on a codeword")
            flit.sent = join(words[2 * i], words[2 * i + 1])


def bounded(word, received, t):
    """The word when it is a codeword within t symbols of the received word, else None."""
    if word is None:
        return None
    dist = sum(1 for x, y in zip(word, received) if x != y)
    if dist > t or any(syndromes(word, t)):
        return None
    return word


def decode_all(words, t, check):
    """Bounded-distance decode by reedsolo; galois decodes the first `check` words as well."""
    results = []
    for received in words:
        try:
            word = list(CODECS[t].decode(bytearray(received))[1])
        except reedsolo.ReedSolomonError:
            word = None
        results.append(bounded(word, received, t))
    sample = words[:check]
    if sample:
        decoded, nerrs = CODES[t].decode(GF(np.array(sample)), output="codeword", errors=True)
        for word, received, nerr, ours in zip(decoded.tolist(), sample, nerrs, results):
            if bounded(word if nerr >= 0 else None, received, t) != ours:
                sys.exit("galois and reedsolo disagree on a decode")
    return results


def split(flit):
    return flit[0::2], flit[1::2]


def join(cw_a, cw_b):
    flit = [0] * 256
    flit[0::2] = cw_a
    flit[1::2] = cw_b
    return flit


class Flit:
    def __init__(self, fec, width, rng):
        self.fec = fec
        self.width = width
        self.t = FEC_T[fec]
        self.flush_after = -1  # beats sent before a flush drops the flit
        self.ll = (rng.getrandbits(1), rng.getrandbits(8), rng.getrandbits(4))
        self.payload = [rng.getrandbits(8) for _ in range(256)]
        self.sent = list(self.payload)  # replaced by the codewords when FEC is on
        self.errors = {}  # flit byte -> XOR value
        self.must_fail = False  # a directed case that needs an uncorrectable flit

    def set_type(self, ftype):
        """Flit type in the low two bits of header byte 0, and no LL message."""
        self.payload[0] = (self.payload[0] & 0xF8) | ftype
        self.sent = list(self.payload)

    def add_error(self, byte, value):
        if value:
            self.errors[byte] = value

    def received(self):
        received = list(self.sent)
        for byte, value in self.errors.items():
            received[byte] ^= value
        return received

    def expected(self, fixed_words):
        received = self.received()
        cw_err = [sum(1 for b in self.errors if b % 2 == c) for c in (0, 1)]
        if self.t == 0:
            return received, received, False, [], cw_err, False
        corrected = []
        unc = False
        miscorrected = False
        for c, word in enumerate(split(received)):
            fixed = fixed_words[c]
            if fixed is None:
                unc = True
                corrected.append(list(word))
            else:
                corrected.append(fixed)
                if fixed != split(self.sent)[c]:
                    miscorrected = True
            if cw_err[c] <= self.t and fixed != split(self.sent)[c]:
                sys.exit("reference decoder failed on a correctable codeword")
        out = join(*corrected)
        if unc:
            return received, received, True, [], cw_err, False
        errs = sorted((b, received[b] ^ out[b]) for b in range(256) if received[b] != out[b])
        return received, out, False, errs, cw_err, miscorrected


def lane_of(byte, width):
    lane = (byte % 64) // 4
    return lane % 8 if width == 1 else lane


def random_errors(flit, rng, counts):
    for c, count in enumerate(counts):
        for sym in rng.sample(range(N), count):
            flit.add_error(2 * sym + c, rng.randrange(1, 256))


def burst(flit, rng, start, length):
    for byte in range(start, min(256, start + length)):
        flit.add_error(byte, rng.randrange(1, 256))


def generator_word(t, shift):
    """g(x) x^shift as a length-128 word: a codeword of weight 2t + 1."""
    gen = [int(x) for x in CODES[t].generator_poly.coeffs]
    word = [0] * N
    for i, coef in enumerate(gen):
        word[N - 1 - shift - (len(gen) - 1) + i] = coef
    return word


def miscorrect(flit, rng, c):
    """t + 1 symbols of a weight-2t+1 codeword: the nearest codeword is a different one."""
    word = generator_word(flit.t, rng.randrange(0, N - 2 * flit.t))
    support = [i for i in range(N) if word[i]]
    for sym in rng.sample(support, flit.t + 1):
        flit.add_error(2 * sym + c, word[sym])


def pick_mode(rng, mode):
    if rng.random() < 0.15:
        return rng.choice((0, 1, 2))
    return mode


def random_counts(rng, t):
    roll = rng.random()
    if roll < 0.15:
        return [0, 0]
    if roll < 0.45:
        return [rng.randint(0, 2), rng.randint(0, 2)]
    if roll < 0.92:
        return [rng.randint(0, t), rng.randint(0, t)]
    return [rng.randint(0, t + 3), rng.randint(t + 1, t + 4)][:: rng.choice((1, -1))]


def build_random(rng, count):
    flits = []
    fec = 2
    width = 0
    while len(flits) < count:
        run = rng.randint(1, 40)
        fec = rng.choice((0, 1, 2, 2, 1)) if rng.random() < 0.7 else fec
        width = 1 if rng.random() < 0.2 else 0
        for _ in range(run):
            flit = Flit(pick_mode(rng, fec), width, rng)
            if flit.t:
                if rng.random() < 0.05:
                    burst(flit, rng, rng.randrange(256), rng.randint(2, 4 * flit.t + 2))
                else:
                    random_errors(flit, rng, random_counts(rng, flit.t))
            else:
                random_errors(flit, rng, [rng.randint(0, 3), rng.randint(0, 3)])
            if rng.random() < 0.01:
                flit.flush_after = rng.randint(1, 3)
            flits.append(flit)
    return flits[:count]


def build_directed(rng):
    flits = []

    def add(fec, width=0):
        flit = Flit(fec, width, rng)
        flits.append(flit)
        return flit

    for fec in (0, 1, 2):
        add(fec)
    for fec in (1, 2):
        t = FEC_T[fec]
        # single errors at the edges of each codeword and in the parity
        for byte in (0, 1, 254, 255, 63, 64, 256 - 4 * t, 256 - 4 * t + 1, 252 - 4 * t):
            add(fec).add_error(byte, rng.randrange(1, 256))
        # two errors: both at the ends of one codeword, and both in beat 0
        f = add(fec)
        f.add_error(0, 0x5A)
        f.add_error(254, 0xA5)
        f = add(fec)
        f.add_error(3, 0x01)
        f.add_error(61, 0x80)
        f = add(fec)
        f.add_error(2, 0xFF)
        f.add_error(4, 0xFF)
        f.add_error(3, 0x11)
        f.add_error(5, 0x22)
        # three, t and t+1 errors in one codeword, the other clean
        for count in (3, t, t + 1):
            for c in (0, 1):
                f = add(fec)
                random_errors(f, rng, [count if c == 0 else 0, count if c == 1 else 0])
        # t errors in both, with parity and beat 0 hits
        f = add(fec)
        random_errors(f, rng, [t, t])
        f = add(fec)
        for sym in list(range(t // 2)) + list(range(N - t // 2, N)):
            f.add_error(2 * sym, rng.randrange(1, 256))
            f.add_error(2 * sym + 1, rng.randrange(1, 256))
        # a burst of 2t bytes puts t errors in each codeword, 2t + 2 bytes one too many
        burst(add(fec), rng, 0, 2 * t)
        burst(add(fec), rng, 256 - 2 * t, 2 * t)
        burst(add(fec), rng, 100, 2 * t + 2)
        # slow flit followed by fast and clean ones, back to back
        f = add(fec)
        random_errors(f, rng, [t, t])
        random_errors(add(fec), rng, [1, 1])
        add(fec)
        random_errors(add(fec), rng, [2, 0])
        add(0)
        f = add(fec)
        random_errors(f, rng, [t, 3])
        add(0)
        random_errors(add(fec), rng, [0, 2])
        # a codeword within t of a different codeword
        for c in (0, 1):
            miscorrect(add(fec), rng, c)
        # many errors
        random_errors(add(fec), rng, [2 * t + 3, 2 * t + 3])
        # x8 flits, lanes folded
        for byte in (0, 36, 40, 127, 200):
            add(fec, 1).add_error(byte, 0x3C)
        f = add(fec, 1)
        random_errors(f, rng, [t, t])
    # mode changes on consecutive flits in every order
    for first in (0, 1, 2):
        for second in (0, 1, 2):
            f = add(first)
            if f.t:
                random_errors(f, rng, [f.t, f.t - 1])
            f = add(second)
            if f.t:
                random_errors(f, rng, [1, 2])
    # flush in mid flit, then continue
    for beats in (1, 2, 3):
        f = add(2)
        random_errors(f, rng, [8, 8])
        f.flush_after = beats
        random_errors(add(2), rng, [1, 0])
    # one slow flit, then a long run of fast payload flits at x8 and at x16, then idle flits
    # among payload flits at x16, and idle flits alone
    for width in (1, 0):
        slow = add(2, width)
        slow.set_type(FT_PAYLOAD)
        random_errors(slow, rng, [8, 8])
        for k in range(24):
            f = add(2, width)
            f.set_type(FT_PAYLOAD)
            random_errors(f, rng, [k % 3, (k + 1) % 3])
    slow = add(2)
    slow.set_type(FT_PAYLOAD)
    random_errors(slow, rng, [8, 8])
    for k in range(16):
        f = add(2)
        f.set_type(FT_IDLE if k % 2 else FT_PAYLOAD)
        random_errors(f, rng, [k % 3, 0])
    slow = add(1)
    slow.set_type(FT_PAYLOAD)
    random_errors(slow, rng, [4, 4])
    for _ in range(8):
        add(1).set_type(FT_IDLE)
    # statuses that queue a two-pass CRC term, among fast, clean and unprotected flits, with cut
    # flits to move the flit phase
    for _ in range(160):
        roll = rng.random()
        if roll < 0.35:
            random_errors(add(2), rng, [rng.randint(5, 8), rng.randint(5, 8)])
        elif roll < 0.55:
            add(0)
        elif roll < 0.80:
            random_errors(add(rng.choice((1, 2))), rng, [rng.randint(0, 2), rng.randint(0, 2)])
        elif roll < 0.93:
            random_errors(add(2), rng, [rng.randint(3, 4), rng.randint(0, 4)])
        else:
            f = add(2)
            random_errors(f, rng, [8, 8])
            f.flush_after = rng.randint(1, 3)
    # sustained slow path at full rate, then fast and clean
    for _ in range(24):
        random_errors(add(2), rng, [8, 8])
    for _ in range(12):
        random_errors(add(1), rng, [4, 3])
    for _ in range(8):
        random_errors(add(2), rng, [2, 2])
    # A header error that flips the flit type between idle and payload, in an uncorrectable flit and in
    # a correctable one. The uncorrectable flit leaves with the received type, the other one with the
    # sent type, and either way the type decides between beat 0 alone and four beats.
    for sent, seen in ((FT_PAYLOAD, FT_IDLE), (FT_IDLE, FT_PAYLOAD)):
        for beyond in (1, 0, None):
            f = add(2)
            f.set_type(sent)
            f.add_error(0, sent ^ seen)
            if beyond is None:
                random_errors(f, rng, [0, 3])
            else:
                f.must_fail = True
                for sym in rng.sample(range(1, N), 2 * f.t + 3):
                    f.add_error(2 * sym + beyond, rng.randrange(1, 256))

    # Fast-solved and slow flits alternating back to back in both orders, at each width and t. The
    # solver drops a fast-solved flit's codewords while the slow neighbours' codewords are in flight.
    def fast_or_slow(fec, width, slow):
        f = add(fec, width)
        t = FEC_T[fec]
        if slow:
            low = 5 if t == 8 else 3
            random_errors(f, rng, [rng.randint(low, t), rng.randint(low, t)][:: rng.choice((1, -1))])
        else:
            random_errors(f, rng, [rng.randint(1, 2), rng.randint(0, 2)][:: rng.choice((1, -1))])
        return f

    for width in (0, 1):
        for fec in (2, 1):
            for slow_first in (True, False):
                for k in range(10):
                    fast_or_slow(fec, width, (k % 2 == 0) == slow_first)
    # The same across parity switches, 16 to 8 and 8 to 16, on every pair of slow and fast flits, and
    # a run that switches on every flit
    for width in (0, 1):
        for first, second in ((2, 1), (1, 2)):
            for slow_a in (True, False):
                for slow_b in (True, False):
                    fast_or_slow(first, width, slow_a)
                    fast_or_slow(second, width, slow_b)
        for k in range(16):
            fast_or_slow(2 if k % 2 else 1, width, k % 3 != 1)
    return flits


def build_switch(rng):
    """A two-pass slow status followed by the statuses of a fast flit and of flits without FEC, as at
    a switch from 16 parity to FEC off. A cut flit after the slow one moves the phase of the others."""
    flits = []

    def add(fec):
        flit = Flit(fec, 0, rng)
        flits.append(flit)
        return flit

    for counts in ([8, 8], [6, 6], [5, 8], [8, 5], [5, 5]):
        for cut in (0, 1, 2, 3):
            for fast_flits in range(7):
                random_errors(add(2), rng, counts)
                if cut:
                    add(2).flush_after = cut
                for k in range(fast_flits):
                    random_errors(add(2), rng, [k % 3, (k + 2) % 3])
                for _ in range(3):
                    add(0)
    return flits


def write(flits, path):
    fixed = {}
    for t in (4, 8):
        group = [f for f in flits if f.t == t]
        words = [list(w) for f in group for w in split(f.received())]
        results = decode_all(words, t, 400)
        for i, flit in enumerate(group):
            fixed[id(flit)] = results[2 * i:2 * i + 2]
    with open(path, "w") as out:
        for num, flit in enumerate(flits):
            received, corrected, unc, errs, cw_err, mis = flit.expected(fixed.get(id(flit)))
            if flit.must_fail and not unc:
                sys.exit(f"flit {num} was meant to be uncorrectable and the reference decoded it")
            lanes = 0
            beat0 = 0
            for byte, _ in errs:
                lanes |= 1 << lane_of(byte, flit.width)
                beat0 |= int(byte < 64)
            fast = int(flit.t == 0 or max(cw_err) <= 2)
            correctable = int(max(cw_err) <= flit.t)
            out.write(f"F {flit.fec} {flit.width} {num & 0xFF:x} {flit.ll[0]} {flit.ll[1]:x} {flit.ll[2]:x} "
                      f"{flit.flush_after & 0xF:x} {int(unc)} {len(errs)} {beat0} {lanes:04x} {fast} "
                      f"{correctable} {int(mis)}\n")
            out.write("R " + bytes(reversed(received)).hex() + "\n")
            out.write("C " + bytes(reversed(corrected)).hex() + "\n")
            out.write("E " + " ".join(f"{b:x} {v:x}" for b, v in errs) + (" " if errs else "") + "\n")
        out.write("X\n")


def main():
    parser = argparse.ArgumentParser(description="Write decoder test vectors for tb_rs_dec")
    parser.add_argument("--kind", choices=("rand", "directed", "switch"), default="rand")
    parser.add_argument("--flits", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + {"rand": 1, "directed": 2, "switch": 3}[args.kind])
    if args.kind == "rand":
        flits = build_random(rng, args.flits)
    elif args.kind == "directed":
        flits = build_directed(rng)
    else:
        flits = build_switch(rng)
    encode_all(flits)
    os.makedirs(args.out, exist_ok=True)
    write(flits, os.path.join(args.out, "rs_vectors.txt"))
    print(f"wrote {len(flits)} flits to rs_vectors.txt")


if __name__ == "__main__":
    main()
