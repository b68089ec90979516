#!/usr/bin/env python3
"""Generate Reed-Solomon line vectors for the sl_ecc unit testbench."""

import argparse
import random
import sys

import galois
import numpy as np

GF = galois.GF(2**8, irreducible_poly=0x11D)
ALPHA = GF(2)
RS = galois.ReedSolomon(255, 253, field=GF, c=1)

N_SYM = 15
N_DEV = 10
N_DATA = 8
N_VIRT = 5
CW_PER_LINE = 8
FOLD_W = 31

RES_OK, RES_CE, RES_UE, RES_MISADDR, RES_POISON = 0, 1, 2, 3, 4

KIND_CLEAN = 0
KIND_SINGLE = 1
KIND_ADDR = 2
KIND_POISON = 3
KIND_DOUBLE = 4
KIND_MIXED = 5


def dev_to_pos(dev):
    """Codeword position of device 0..9 (data 0..7 at 2..9, check 8/9 at 0/1)."""
    return dev + 2 if dev < N_DATA else dev - N_DATA


# Own systematic encoder: c0, c1 from x^p mod g(x), g(x) = (x + a)(x + a^2)
G1 = ALPHA + ALPHA**2
G0 = ALPHA**3
XPOW_MOD_G = []
_b, _a = GF(0), GF(1)
for _p in range(N_SYM):
    XPOW_MOD_G.append((_a, _b))
    _b, _a = G1 * _b + _a, G0 * _b


def own_check_symbols(symbols):
    """symbols[2..14] given; return (c0, c1)."""
    c0, c1 = GF(0), GF(0)
    for p in range(2, N_SYM):
        a, b = XPOW_MOD_G[p]
        c0 += a * symbols[p]
        c1 += b * symbols[p]
    return c0, c1


def virtual_symbols(fold):
    return [(fold >> (8 * j)) & 0xFF for j in range(N_VIRT)]


def encode_codeword(data8, fold, poison):
    """Return the 15 symbols c0..c14 as ints."""
    sym = [0] * N_SYM
    for d in range(N_DATA):
        sym[2 + d] = data8[d]
    for j, v in enumerate(virtual_symbols(fold)):
        sym[10 + j] = v
    # galois orders coefficients from the highest degree
    message = GF([sym[p] for p in range(N_SYM - 1, 1, -1)])
    codeword = RS.encode(message)
    c1, c0 = int(codeword[-2]), int(codeword[-1])
    own0, own1 = own_check_symbols(GF(sym))
    if (int(own0), int(own1)) != (c0, c1):
        sys.exit("own encoder disagrees with galois")
    if poison:
        c0 ^= 0xFF
        c1 ^= 0xFF
    sym[0], sym[1] = c0, c1
    return sym


def syndromes(sym):
    s1 = GF(0)
    s2 = GF(0)
    for p in range(N_SYM):
        s1 += GF(sym[p]) * ALPHA**p
        s2 += GF(sym[p]) * ALPHA**(2 * p)
    return int(s1), int(s2)


def poison_syndromes():
    """Syndromes of the poison pattern alone: 0xFF added at positions 0 and 1."""
    err = galois.Poly([0xFF, 0xFF], field=GF)
    s1 = err(ALPHA)
    s2 = err(ALPHA**2)
    return int(s1), int(s2)


POISON_SYND = poison_syndromes()


def locate(s1, s2):
    """Position i with S2 = S1 * alpha^i, or None."""
    if s1 == 0:
        return None
    hits = [i for i in range(N_SYM) if GF(s2) == GF(s1) * ALPHA**i]
    return hits[0] if len(hits) == 1 else None


def decode_line(stored, fold):
    """stored[k] = 10 device symbols per codeword (data 0..7, check 8, 9).

    Returns (result, data bytes, syndrome word) following the decode rule.
    """
    synd = []
    for k in range(CW_PER_LINE):
        sym = [0] * N_SYM
        for dev in range(N_DEV):
            sym[dev_to_pos(dev)] = stored[k][dev]
        for j, v in enumerate(virtual_symbols(fold)):
            sym[10 + j] = v
        synd.append(syndromes(sym))
    nonzero = [k for k in range(CW_PER_LINE) if synd[k] != (0, 0)]
    mask = sum(1 << k for k in nonzero)
    data = [stored[k][d] for k in range(CW_PER_LINE) for d in range(N_DATA)]
    if not nonzero:
        return RES_OK, data, 0x0F000000
    locs = {locate(*synd[k]) for k in nonzero}
    s1, s2 = synd[nonzero[0]]
    if all(synd[k] == POISON_SYND for k in range(CW_PER_LINE)):
        return RES_POISON, data, (15 << 24) | (mask << 16) | (s2 << 8) | s1
    if len(locs) == 1 and None not in locs:
        pos = locs.pop()
        word = (pos << 24) | (mask << 16) | (s2 << 8) | s1
        if pos >= 10:
            return RES_MISADDR, data, word
        for k in nonzero:
            if pos >= 2:
                err = GF(synd[k][0]) / ALPHA**pos
                data[8 * k + pos - 2] ^= int(err)
        return RES_CE, data, word
    return RES_UE, data, (15 << 24) | (mask << 16) | (s2 << 8) | s1


def lane_image(stored):
    """Two 320-bit DFI cycles; device d of beat b at bits 40*(b%8)+4d."""
    cycles = [0, 0]
    for k in range(CW_PER_LINE):
        for dev in range(N_DEV):
            sym = stored[k][dev]
            for nib, beat in ((sym & 0xF, 2 * k), (sym >> 4, 2 * k + 1)):
                cycles[beat // 8] |= nib << (40 * (beat % 8) + 4 * dev)
    return cycles


def encode_line(line_bytes, fold, poison):
    stored = []
    for k in range(CW_PER_LINE):
        sym = encode_codeword(line_bytes[8 * k:8 * k + 8], fold, poison)
        stored.append([sym[dev_to_pos(dev)] for dev in range(N_DEV)])
    return stored


def galois_corrects(stored, err_stored, fold):
    """Independent check of single-device vectors with the galois decoder."""
    for k in range(CW_PER_LINE):
        sym = [0] * N_SYM
        for dev in range(N_DEV):
            sym[dev_to_pos(dev)] = stored[k][dev] ^ err_stored[k][dev]
        for j, v in enumerate(virtual_symbols(fold)):
            sym[10 + j] = v
        received = GF([sym[p] for p in range(N_SYM - 1, -1, -1)])
        message, nerr = RS.decode(received, errors=True)
        want = GF([stored[k][d] for d in range(N_DATA - 1, -1, -1)])
        if nerr < 0 or not np.array_equal(message[-N_DATA:], want):
            return False
    return True


def to_int(byte_list):
    return sum(b << (8 * i) for i, b in enumerate(byte_list))


def make_vector(rng, kind, fold, line, poison, err, rd_fold, note):
    """err[k][dev] = error symbol per codeword and device."""
    stored = encode_line(line, fold, poison)
    image = lane_image(stored)
    err_image = lane_image(err)
    received = [[stored[k][d] ^ err[k][d] for d in range(N_DEV)] for k in range(CW_PER_LINE)]
    result, data, synd = decode_line(received, rd_fold)
    clean = not any(any(row) for row in err)
    if kind == KIND_POISON and clean and rd_fold == fold and result != RES_POISON:
        sys.exit(f"model does not report a clean poisoned line as poisoned ({note})")
    if kind != KIND_POISON and result == RES_POISON and not both_check_devices_inverted(err):
        sys.exit(f"model reports poison for a line that was not poisoned ({note})")
    if kind == KIND_SINGLE:
        if result != RES_CE or data != line:
            sys.exit(f"model does not correct a single-device error ({note})")
        if not galois_corrects(stored, err, fold):
            sys.exit(f"galois does not correct a single-device error ({note})")
    fields = [
        f"{kind:x}",
        f"{fold:08x}",
        f"{int(poison):x}",
        f"{to_int(line):0128x}",
        f"{image[0]:080x}",
        f"{image[1]:080x}",
        f"{err_image[0]:080x}",
        f"{err_image[1]:080x}",
        f"{rd_fold:08x}",
        f"{result:x}",
        f"{to_int(data):0128x}",
        f"{synd:08x}",
    ]
    return " ".join(fields)


def both_check_devices_inverted(err):
    """The one error pattern that is the poison pattern itself."""
    return all(err[k][8] == 0xFF and err[k][9] == 0xFF and not any(err[k][:8])
               for k in range(CW_PER_LINE))


def no_errors():
    return [[0] * N_DEV for _ in range(CW_PER_LINE)]


def device_error(rng, err, dev, all_bits):
    for k in range(CW_PER_LINE):
        err[k][dev] = 0xFF if all_bits else rng.randrange(256)
    if not any(err[k][dev] for k in range(CW_PER_LINE)):
        err[rng.randrange(CW_PER_LINE)][dev] = rng.randrange(1, 256)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=20240)
    parser.add_argument("--out", default="dv/tests/cases/ecc_vectors.txt")
    parser.add_argument("--single", type=int, default=20)
    parser.add_argument("--addr", type=int, default=20)
    parser.add_argument("--double", type=int, default=400)
    parser.add_argument("--sparse", type=int, default=200)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    def rand_line():
        return [rng.randrange(256) for _ in range(64)]

    def rand_fold():
        return rng.getrandbits(FOLD_W)

    lines = []
    counts = {}

    def add(kind, *rest):
        lines.append(make_vector(rng, kind, *rest))
        counts[kind] = counts.get(kind, 0) + 1

    # Clean lines, including all-zero and all-ones data
    for n in range(40):
        line = [0] * 64 if n == 0 else [0xFF] * 64 if n == 1 else rand_line()
        fold = 0 if n == 0 else rand_fold()
        add(KIND_CLEAN, fold, line, False, no_errors(), fold, "clean")

    # Every single device, random and all-bits
    for dev in range(N_DEV):
        for n in range(args.single + 1):
            err = no_errors()
            device_error(rng, err, dev, n == args.single)
            fold = rand_fold()
            add(KIND_SINGLE, fold, rand_line(), False, err, fold, f"device {dev}")

    # Address mismatch on each virtual symbol the 31-bit fold address reaches
    for sym in range((FOLD_W + 7) // 8):
        bits = min(8, FOLD_W - 8 * sym)
        for n in range(args.addr):
            fold = rand_fold()
            flip = rng.randrange(1, 1 << bits) if n else (1 << bits) - 1
            add(KIND_ADDR, fold, rand_line(), False, no_errors(), fold ^ (flip << (8 * sym)),
                f"symbol {sym}")

    # Poisoned lines, clean and with a device error
    for n in range(20):
        err = no_errors()
        if n >= 10:
            device_error(rng, err, rng.randrange(N_DEV), False)
        fold = rand_fold()
        add(KIND_POISON, fold, rand_line(), True, err, fold, "poison")

    # Double-device faults: every pair all-bits, then random pairs
    for dev_a in range(N_DEV):
        for dev_b in range(dev_a + 1, N_DEV):
            err = no_errors()
            device_error(rng, err, dev_a, True)
            device_error(rng, err, dev_b, True)
            fold = rand_fold()
            add(KIND_DOUBLE, fold, rand_line(), False, err, fold, "double all-bits")
    for n in range(args.double):
        dev_a, dev_b = rng.sample(range(N_DEV), 2)
        err = no_errors()
        device_error(rng, err, dev_a, False)
        device_error(rng, err, dev_b, False)
        fold = rand_fold()
        add(KIND_DOUBLE, fold, rand_line(), False, err, fold, "double")

    # Double-device faults confined to one codeword (bit flips in one burst)
    for n in range(args.sparse):
        dev_a, dev_b = rng.sample(range(N_DEV), 2)
        err = no_errors()
        k = rng.randrange(CW_PER_LINE)
        err[k][dev_a] = rng.randrange(1, 256)
        err[k][dev_b] = rng.randrange(1, 256)
        fold = rand_fold()
        add(KIND_DOUBLE, fold, rand_line(), False, err, fold, "double in one codeword")

    # A device error together with an address mismatch
    for n in range(20):
        err = no_errors()
        device_error(rng, err, rng.randrange(N_DEV), False)
        fold = rand_fold()
        add(KIND_MIXED, fold, rand_line(), False, err, fold ^ (1 << rng.randrange(FOLD_W)),
            "mixed")

    # Poisoned all-zero and all-ones lines, then poisoned lines read at another
    # address, whose syndromes are no longer those of the poison pattern
    for n in range(2):
        fold = rand_fold()
        add(KIND_POISON, fold, [0xFF * n] * 64, True, no_errors(), fold, "poison constant")
    for n in range(10):
        fold = rand_fold()
        add(KIND_POISON, fold, rand_line(), True, no_errors(), fold ^ (1 << rng.randrange(FOLD_W)),
            "poison misaddressed")

    with open(args.out, "w") as out:
        out.write(f"# generated by dv/ecc/gen_vectors.py --seed {args.seed} (galois "
                  f"{galois.__version__}); do not edit\n")
        out.write("# kind fold poison line enc0 enc1 err0 err1 rd_fold result data synd\n")
        for text in lines:
            out.write(text + "\n")
    print(f"wrote {len(lines)} vectors to {args.out}: " +
          ", ".join(f"kind {k}: {v}" for k, v in sorted(counts.items())))


if __name__ == "__main__":
    main()
