#!/usr/bin/env python3
"""Write FP32 add test vectors for the atomic ALU testbench.

Usage: gen_vectors.py <outdir> [--count N] [--seed S]

Writes <outdir>/fp32_add.hex for $readmemh. Entry 0 holds the number of vectors.
Every later entry is 96 bits: operand a (the old value), operand b, expected sum.
Expected sums come from Berkeley SoftFloat (softfloatpy) with round to nearest
even. A NaN result is replaced by the default NaN 0x7fc00000, because the ALU
returns it for every NaN input and for inf + -inf.
"""

import argparse
import pathlib
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("gen_vectors.py: softfloatpy is missing (python3 -m pip install softfloatpy)")

DEFAULT_NAN = 0x7FC00000
MASK32 = 0xFFFFFFFF
FRAC_MASK = 0x7FFFFF
MAX_NORMAL = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
INF = 0x7F800000


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def reference_add(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    result = int.from_bytes(sf.f32_add(to_float(a), to_float(b)).to_bytes(), "big")
    if (result & 0x7F800000) == INF and (result & FRAC_MASK) != 0:
        return DEFAULT_NAN
    return result


def pack(sign, exp, frac):
    return ((sign & 1) << 31) | ((exp & 0xFF) << 23) | (frac & FRAC_MASK)


def is_nan(bits):
    return (bits & 0x7F800000) == INF and (bits & FRAC_MASK) != 0


def special_values(rng):
    values = [0x00000000, 0x80000000, INF, 0xFF800000, DEFAULT_NAN, 0xFFC00000,
              0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7FC12345, 0x00000001, 0x80000001,
              0x007FFFFF, 0x807FFFFF, 0x00400000, MIN_NORMAL, 0x80800000, MAX_NORMAL,
              0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F7FFFFF, 0x33800000, 0x34000000,
              0x4B800000, 0x7F000000, 0x00800001, 0x3FFFFFFF]
    values += [pack(rng.getrandbits(1), 0, rng.getrandbits(23)) for _ in range(8)]
    return values


def random_vectors(rng, count):
    return [(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(count)]


def near_exponent_vectors(rng, count):
    out = []
    for _ in range(count):
        exp = rng.randrange(1, 255)
        delta = rng.randrange(-30, 31)
        exp_b = min(max(exp + delta, 0), 254)
        out.append((pack(rng.getrandbits(1), exp, rng.getrandbits(23)),
                    pack(rng.getrandbits(1), exp_b, rng.getrandbits(23))))
    return out


def subnormal_vectors(rng, count):
    out = []
    for _ in range(count):
        a = pack(rng.getrandbits(1), 0, rng.getrandbits(23))
        kind = rng.randrange(3)
        if kind == 0:
            b = pack(rng.getrandbits(1), 0, rng.getrandbits(23))
        elif kind == 1:
            b = pack(rng.getrandbits(1), rng.randrange(1, 4), rng.getrandbits(23))
        else:
            b = pack(rng.getrandbits(1), rng.randrange(1, 40), rng.getrandbits(23))
        out.append((a, b) if rng.getrandbits(1) else (b, a))
    return out


def halfway_vectors(rng, count):
    # b is exactly half an ulp of a (or a little off it), so the sum sits on a tie
    out = []
    for _ in range(count):
        exp = rng.randrange(1, 255)
        frac = rng.getrandbits(23)
        sign = rng.getrandbits(1)
        a = pack(sign, exp, frac)
        half_exp = exp - 24
        frac_b = rng.choice([0, 0, 0, 1, FRAC_MASK, rng.getrandbits(23)])
        sign_b = sign if rng.getrandbits(2) else sign ^ 1
        if half_exp >= 1:
            b = pack(sign_b, half_exp, frac_b)
        else:
            # half an ulp below the normal range is a subnormal bit pattern
            shift = 1 - half_exp
            b = pack(sign_b, 0, (0x800000 | frac_b) >> shift if shift < 24 else 0)
        out.append((a, b) if rng.getrandbits(1) else (b, a))
    return out


def cancellation_vectors(rng, count):
    out = []
    for _ in range(count):
        a = pack(rng.getrandbits(1), rng.randrange(0, 255), rng.getrandbits(23))
        kind = rng.randrange(4)
        if kind == 0:
            b = a ^ 0x80000000
        elif kind == 1:
            b = (a ^ 0x80000000) + rng.randrange(-4, 5)
        elif kind == 2:
            b = ((a ^ 0x80000000) & ~FRAC_MASK) | rng.getrandbits(23)
        else:
            b = (a ^ 0x80000000) - (1 << 23) + rng.randrange(-3, 4)
        b &= MASK32
        out.append((a, b))
    return out


def overflow_vectors(rng, count):
    out = []
    for _ in range(count):
        a = pack(0, rng.randrange(250, 255), rng.getrandbits(23))
        b = pack(0, rng.randrange(200, 255), rng.getrandbits(23))
        sign = rng.getrandbits(1)
        out.append((a | (sign << 31), b | (sign << 31)))
    out.append((MAX_NORMAL, pack(0, 254 - 24, 0)))
    out.append((MAX_NORMAL, pack(0, 254 - 24, 1)))
    out.append((MAX_NORMAL, pack(0, 254 - 25, FRAC_MASK)))
    out.append((0xFF7FFFFF, pack(1, 254 - 24, 0)))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("outdir")
    parser.add_argument("--count", type=int, default=4000,
                        help="vectors per random category")
    parser.add_argument("--seed", type=int, default=575)
    opts = parser.parse_args()

    rng = random.Random(opts.seed)
    specials = special_values(rng)
    pairs = [(a, b) for a in specials for b in specials]
    pairs += random_vectors(rng, opts.count)
    pairs += near_exponent_vectors(rng, opts.count)
    pairs += subnormal_vectors(rng, opts.count)
    pairs += halfway_vectors(rng, opts.count)
    pairs += cancellation_vectors(rng, opts.count)
    pairs += overflow_vectors(rng, opts.count // 8)

    outdir = pathlib.Path(opts.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    path = outdir / "fp32_add.hex"
    lines = [f"{len(pairs):024x}"]
    for a, b in pairs:
        lines.append(f"{a:08x}{b:08x}{reference_add(a, b):08x}")
    path.write_text("\n".join(lines) + "\n")

    nan_inputs = sum(1 for a, b in pairs if is_nan(a) or is_nan(b))
    print(f"gen_vectors.py: wrote {len(pairs)} vectors ({nan_inputs} with a NaN input) to {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
