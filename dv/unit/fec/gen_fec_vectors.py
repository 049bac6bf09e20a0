#!/usr/bin/env python3
"""Write test vectors for the FEC unit testbenches (transmit encoder, receive CRC, CRC correction term).

CRC values come from zlib, RS parity from reedsolo, cross-checked against galois.
"""

import argparse
import os
import random
import sys
import zlib

import galois
import numpy as np
import reedsolo

FLIT_BYTES = 256
BEAT_BYTES = 64
MAX_ERRS = 16
T_OF_MODE = {0: 0, 1: 4, 2: 8}

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS_GALOIS = {t: galois.ReedSolomon(255, 255 - 2 * t, field=GF, c=1) for t in (4, 8)}
RS_REEDSOLO = {
    t: reedsolo.RSCodec(2 * t, nsize=255, fcr=1, prim=0x11D, generator=2, c_exp=8) for t in (4, 8)
}


def crc_span(t):
    return 252 - 4 * t


def encode_flit(data, mode):
    """Return the flit with CRC and parity inserted, checked by two RS implementations."""
    t = T_OF_MODE[mode]
    flit = bytearray(data)
    span = crc_span(t)
    flit[span:] = bytes(FLIT_BYTES - span)
    flit[span : span + 4] = zlib.crc32(bytes(flit[:span])).to_bytes(4, "little")
    if t == 0:
        return flit
    for cw in (0, 1):
        msg = bytes(flit[cw : FLIT_BYTES - 4 * t : 2])
        code = RS_REEDSOLO[t].encode(bytearray(msg))
        ref = RS_GALOIS[t].encode(GF(np.frombuffer(msg, dtype=np.uint8)))
        parity = bytes(code[-2 * t :])
        if parity != bytes(np.array(ref[-2 * t :], dtype=np.uint8)):
            sys.exit("reedsolo and galois disagree on RS parity")
        flit[FLIT_BYTES - 4 * t + cw :: 2] = parity
    return flit


def flit_hex_beats(flit):
    return [
        "%0128x" % int.from_bytes(bytes(flit[64 * k : 64 * (k + 1)]), "little") for k in range(4)
    ]


def random_data(rng, kind):
    if kind == 0:
        return bytes(rng.getrandbits(8) for _ in range(FLIT_BYTES))
    if kind == 1:
        return bytes(FLIT_BYTES)
    if kind == 2:
        return bytes([0xFF] * FLIT_BYTES)
    # sparse
    data = bytearray(FLIT_BYTES)
    for _ in range(rng.randint(1, 4)):
        data[rng.randrange(FLIT_BYTES)] = 1 << rng.randrange(8)
    return bytes(data)


def pick_data_kind(rng):
    r = rng.random()
    if r < 0.85:
        return 0
    return rng.choice([1, 2, 3])


def write_lines(path, lines):
    with open(path, "w") as f:
        for line in lines:
            f.write(line + "\n")


def gen_tx(args, rng):
    """Flits with random modes and spacing; the don't-care words carry junk half the time."""
    inputs, expects, ctls = [], [], []
    mode = 0
    for n in range(args.flits):
        if n < 12:
            mode = n % 3
        elif rng.random() < 0.3:
            mode = rng.randrange(3)
        data = random_data(rng, pick_data_kind(rng))
        good = encode_flit(data, mode)
        sent = bytearray(data)
        t = T_OF_MODE[mode]
        if rng.random() < 0.5:
            sent[crc_span(t) :] = bytes(FLIT_BYTES - crc_span(t))
        inputs += flit_hex_beats(sent)
        expects += flit_hex_beats(good)
        spacing = 1 if rng.random() < 0.3 else 0
        gap = 0 if rng.random() < 0.7 else rng.randint(1, 3)
        ctls.append("%x%x%x" % (mode, spacing, gap))
    write_lines(os.path.join(args.out, "tx_in.hex"), inputs)
    write_lines(os.path.join(args.out, "tx_exp.hex"), expects)
    write_lines(os.path.join(args.out, "tx_ctl.hex"), ctls)
    write_lines(os.path.join(args.out, "tx_count.txt"), ["%d" % args.flits])


def crc_delta(errs, t):
    """CRC correction term for a list of (pos, value) corrections."""
    span = crc_span(t)
    err_span = bytearray(span)
    flip = 0
    for pos, val in errs:
        if pos < span:
            err_span[pos] ^= val
        elif pos < span + 4:
            flip ^= val << (8 * (pos - span))
    lin = zlib.crc32(bytes(err_span)) ^ zlib.crc32(bytes(span))
    return lin ^ flip


def gen_rx(args, rng):
    """Raw flits with errors and the decoder statuses that would describe them.

    Each flit gets a class of error pattern, and the reported corrections are
    either exact, partial, or with a wrong value, so both verdicts occur.
    """
    raws, ctls, crcs, stats = [], [], [], []
    for n in range(args.flits):
        mode = n % 3 if n < 12 else rng.randrange(3)
        t = T_OF_MODE[mode]
        span = crc_span(t)
        good = encode_flit(random_data(rng, pick_data_kind(rng)), mode)
        pattern = rng.choice(["clean", "data", "crc", "parity", "mixed", "mixed"])
        if t == 0 and pattern == "parity":
            pattern = "data"
        nerr = 0 if pattern == "clean" else rng.randint(1, MAX_ERRS if t else 8)
        pools = {
            "data": list(range(span)),
            "crc": list(range(span, span + 4)),
            "parity": list(range(span + 4, FLIT_BYTES)),
            "mixed": list(range(FLIT_BYTES)),
            "clean": [],
        }
        pool = pools[pattern]
        nerr = min(nerr, len(pool))
        positions = rng.sample(pool, nerr)
        errs = [(p, rng.randint(1, 255)) for p in positions]
        raw = bytearray(good)
        for p, v in errs:
            raw[p] ^= v
        report = rng.choice(["exact", "exact", "exact", "partial", "wrong", "none"])
        if report == "exact" or not errs:
            reported = list(errs)
        elif report == "partial":
            reported = errs[: rng.randrange(len(errs))]
        elif report == "wrong":
            k = rng.randrange(len(errs))
            reported = list(errs)
            reported[k] = (reported[k][0], reported[k][1] ^ rng.randint(1, 255))
        else:
            reported = []
        crc_calc = zlib.crc32(bytes(raw[:span]))
        crc_rcvd = int.from_bytes(bytes(raw[span : span + 4]), "little")
        delta = crc_delta(reported, t)
        corrected = bytearray(raw)
        for p, v in reported:
            corrected[p] ^= v
        passes = zlib.crc32(bytes(corrected[:span])) == int.from_bytes(
            bytes(corrected[span : span + 4]), "little"
        )
        if passes != ((crc_calc ^ crc_rcvd ^ delta) == 0):
            sys.exit("CRC correction term model is inconsistent")
        raws += flit_hex_beats(raw)
        spacing = 1 if rng.random() < 0.3 else 0
        gap = 0 if rng.random() < 0.7 else rng.randint(1, 3)
        ctls.append("%x%x%x" % (mode, spacing, gap))
        crcs.append("%08x%08x%x" % (crc_calc, crc_rcvd, int(passes)))
        # status: slot, mode, then 16 entries of valid, pos, value; unused entries carry junk
        slots = ["%x" % (n % 16), "%x" % mode]
        order = list(range(MAX_ERRS))
        rng.shuffle(order)
        entries = [None] * MAX_ERRS
        for i, (p, v) in enumerate(reported):
            entries[order[i]] = (p, v)
        for e in entries:
            if e is None:
                slots.append("0%02x%02x" % (rng.randrange(256), rng.randrange(256)))
            else:
                slots.append("1%02x%02x" % e)
        stats.append("".join(slots) + "%08x" % delta)
    write_lines(os.path.join(args.out, "rx_raw.hex"), raws)
    write_lines(os.path.join(args.out, "rx_ctl.hex"), ctls)
    write_lines(os.path.join(args.out, "rx_crc.hex"), crcs)
    write_lines(os.path.join(args.out, "rx_status.hex"), stats)
    write_lines(os.path.join(args.out, "rx_count.txt"), ["%d" % args.flits])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["tx", "rx"])
    parser.add_argument("--out", default=".")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--flits", type=int, default=600)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    if args.kind == "tx":
        gen_tx(args, rng)
    else:
        gen_rx(args, rng)


if __name__ == "__main__":
    main()
