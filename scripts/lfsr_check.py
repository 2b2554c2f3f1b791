#!/usr/bin/env python3
"""Check the period and the sample independence of the LFSR of the interface specification."""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
WIDTH = 31
LEAP = 16
PERIOD = (1 << WIDTH) - 1
TOP_BITS = range(8, 16)
TRINOMIAL = [30, 27]


def spec_step(path):
    text = path.read_text()
    step = re.search(r"s' = \{s\[29:0\], ((?:s\[\d+\](?: \^ )?)+)\}", text)
    stated = re.search(r"characteristic polynomial ((?:x\^\d+ \+\s+)+1) is irreducible", text)
    if not step or not stated:
        sys.exit(f"no LFSR step or characteristic polynomial found in {path}")
    taps = [int(t) for t in re.findall(r"s\[(\d+)\]", step.group(1))]
    exponents = [int(e) for e in re.findall(r"x\^(\d+)", stated.group(1))] + [0]
    return taps, sum(1 << e for e in exponents)


def step(state, taps):
    bit = 0
    for t in taps:
        bit ^= (state >> t) & 1
    return ((state << 1) & PERIOD) | bit


def poly_text(poly):
    terms = [("x^%d" % e if e > 1 else ("x" if e == 1 else "1")) for e in range(poly.bit_length() - 1, -1, -1)
             if poly >> e & 1]
    return " + ".join(terms)


# characteristic polynomial from the stepped sequence (Berlekamp-Massey over GF(2))
def char_poly(taps):
    state, bits = 1, []
    for _ in range(4 * WIDTH):
        bits.append(state & 1)
        state = step(state, taps)
    c, b, length, shift = 1, 1, 0, 1
    for n in range(len(bits)):
        d = bits[n]
        for i in range(1, length + 1):
            d ^= (c >> i & 1) & bits[n - i]
        if d:
            t = c
            c ^= b << shift
            if 2 * length <= n:
                length, b, shift = n + 1 - length, t, 1
                continue
        shift += 1
    # the connection polynomial is the reciprocal of the characteristic one
    return sum(1 << (length - i) for i in range(length + 1) if c >> i & 1)


def poly_mod(a, m):
    while a.bit_length() >= m.bit_length():
        a ^= m << (a.bit_length() - m.bit_length())
    return a


def poly_mulmod(a, b, m):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a = poly_mod(a << 1, m)
    return poly_mod(result, m)


def poly_gcd(a, b):
    while b:
        a, b = b, poly_mod(a, b)
    return a


# Rabin's test; the degree is prime, so x^2 - x is the one other power to try
def irreducible(poly):
    degree = poly.bit_length() - 1
    power = 2
    for _ in range(degree - 1):
        power = poly_mulmod(power, power, poly)
    power = poly_mulmod(power, power, poly)
    return power == 2 and poly_gcd(poly, 0b110) == 1


def is_prime(n):
    return n > 1 and all(n % d for d in range(2, int(n ** 0.5) + 1))


# matrices over GF(2) as lists of row bit masks, acting on the state as a column vector
def step_matrix(taps):
    columns = [step(1 << j, taps) for j in range(WIDTH)]
    return [sum((columns[j] >> i & 1) << j for j in range(WIDTH)) for i in range(WIDTH)]


def mat_mul(a, b):
    result = []
    for row in a:
        acc = 0
        for j in range(WIDTH):
            if row >> j & 1:
                acc ^= b[j]
        result.append(acc)
    return result


def mat_pow(m, n):
    result = [1 << i for i in range(WIDTH)]
    while n:
        if n & 1:
            result = mat_mul(result, m)
        m = mat_mul(m, m)
        n >>= 1
    return result


def rank(rows):
    rows, count = list(rows), 0
    for bit in range(WIDTH):
        pivot = next((r for r in rows if r >> bit & 1), None)
        if pivot is None:
            continue
        rows.remove(pivot)
        rows = [r ^ pivot if r >> bit & 1 else r for r in rows]
        count += 1
    return count


def sample_ranks(taps):
    leap = mat_pow(step_matrix(taps), LEAP)
    ranks = []
    for j in range(1, 5):
        later = mat_pow(leap, j)
        ranks.append(rank([1 << b for b in TOP_BITS] + [later[b] for b in TOP_BITS]))
    return leap, ranks


def main():
    path = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "doc/interface.rst"
    taps, stated = spec_step(path)
    failures = []

    print("step feedback " + " ^ ".join(f"s[{t}]" for t in taps))
    poly = char_poly(taps)
    print(f"characteristic polynomial {poly_text(poly)}")
    if poly != stated:
        failures.append(f"stated polynomial {poly_text(stated)} differs")
    if poly.bit_length() - 1 != WIDTH or not irreducible(poly):
        failures.append("polynomial not irreducible of degree 31")
    else:
        print("irreducible of degree 31")
    if not is_prime(PERIOD):
        failures.append("2^31 - 1 not prime")

    leap, ranks = sample_ranks(taps)
    identity = [1 << i for i in range(WIDTH)]
    state = 0x1234567
    for _ in range(LEAP):
        state = step(state, taps)
    if sum((bin(row & 0x1234567).count("1") & 1) << i for i, row in enumerate(leap)) != state:
        failures.append("leap matrix differs from sixteen steps")
    full = mat_pow(leap, PERIOD)
    print(f"leap matrix L = M^16: L^(2^31 - 1) {'=' if full == identity else '!='} I, "
          f"L {'=' if leap == identity else '!='} I, 2^31 - 1 prime")
    if full != identity or leap == identity:
        failures.append("period of the leap is not 2^31 - 1")

    print("rank of u[15:8] of samples k and k+j, j = 1 to 4: " + " ".join(map(str, ranks)))
    if any(r != 16 for r in ranks):
        failures.append("u[15:8] of two samples not independent")

    _, trinomial_ranks = sample_ranks(TRINOMIAL)
    trinomial = char_poly(TRINOMIAL)
    reciprocal = int(bin(trinomial)[:1:-1], 2)
    print(f"feedback s[30] ^ s[27] (characteristic polynomial {poly_text(trinomial)}, reciprocal "
          f"{poly_text(reciprocal)}): ranks " + " ".join(map(str, trinomial_ranks)))
    if all(r == 16 for r in trinomial_ranks):
        failures.append("the trinomial passes the rank test")

    for failure in failures:
        print("FAIL " + failure)
    print("LFSR check " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
