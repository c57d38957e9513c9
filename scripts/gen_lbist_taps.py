#!/usr/bin/env python3
"""Logic BIST polynomial and phase-shifter tap table generator.

Writes rtl/obm_lbist_taps_pkg.sv. For each allowed ring width it picks the primitive
pentanomial with the lowest middle taps, draws three distinct ring taps for each of the 512
chains from a seeded xorshift32 sequence, skipping triples too close to an earlier chain, and
checks again that no two chains receive the same sequence shifted by fewer than 4,096 steps.
"""

import argparse
import sys

WIDTHS = (32, 64, 96, 128)
MAX_CHAINS = 512
MAX_SHIFT = 4096

# Prime factors of 2^W - 1, checked below by multiplication and a primality test
FACTORS = {
    32: (3, 5, 17, 257, 65537),
    64: (3, 5, 17, 257, 641, 65537, 6700417),
    96: (3, 5, 7, 13, 17, 97, 193, 241, 257, 673, 65537, 22253377),
    128: (3, 5, 17, 257, 641, 65537, 274177, 6700417, 67280421310721),
}
REPEATED = {96: {3: 2}}


def is_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def check_factors(width):
    product = 1
    for q in FACTORS[width]:
        if not is_prime(q):
            sys.exit(f"gen_lbist_taps: factor {q} of 2^{width}-1 is not prime")
        product *= q ** REPEATED.get(width, {}).get(q, 1)
    if product != (1 << width) - 1:
        sys.exit(f"gen_lbist_taps: factors of 2^{width}-1 do not multiply out")


def polymulmod(a, b, poly, width):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a >> width & 1:
            a ^= poly
    return result


def x_pow(exponent, poly, width):
    result, base = 1, 2
    while exponent:
        if exponent & 1:
            result = polymulmod(result, base, poly, width)
        base = polymulmod(base, base, poly, width)
        exponent >>= 1
    return result


def is_primitive(poly, width):
    order = (1 << width) - 1
    if x_pow(order, poly, width) != 1:
        return False
    return all(x_pow(order // q, poly, width) != 1 for q in FACTORS[width])


def find_poly(width):
    """Primitive x^W + x^a + x^b + x^c + 1 with the smallest a, then b, then c."""
    for a in range(3, width):
        for b in range(2, a):
            for c in range(1, b):
                poly = (1 << width) | (1 << a) | (1 << b) | (1 << c) | 1
                if is_primitive(poly, width):
                    return poly
    sys.exit(f"gen_lbist_taps: no primitive pentanomial of degree {width}")


def xorshift32(state):
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state


def step_vector(vector, low, top):
    """Row vector of a chain's taps after one ring step: v A, A the Galois ring step."""
    feedback = bin(vector & low).count("1") & 1
    return (vector >> 1) | (feedback << top)


def draw_taps(width, poly):
    """Three distinct taps per chain, each the next xorshift32 value mod W, repeats skipped.

    A triple is dropped when its sequence lies fewer than MAX_SHIFT steps before or after an
    earlier chain's, and the next triple is drawn from where the sequence stands.
    """
    low = poly & ((1 << width) - 1)
    top = width - 1
    state = 0x9E3779B9 ^ width
    taps, accepted, ahead = [], set(), set()
    while len(taps) < MAX_CHAINS:
        chosen = []
        while len(chosen) < 3:
            state = xorshift32(state)
            tap = state % width
            if tap not in chosen:
                chosen.append(tap)
        vector = sum(1 << tap for tap in chosen)
        if vector in ahead:
            continue
        orbit, probe = [], vector
        for shift in range(MAX_SHIFT):
            if shift and probe in accepted:
                break
            orbit.append(probe)
            probe = step_vector(probe, low, top)
        else:
            taps.append(tuple(chosen))
            accepted.add(vector)
            ahead.update(orbit)
    return taps


def check_separation(width, poly, taps):
    """Check every pair again: chain d sees chain c's sequence k steps later when v_d = v_c A^k."""
    low = poly & ((1 << width) - 1)
    top = width - 1
    seen = {}
    for chain, triple in enumerate(taps):
        if len(set(triple)) != 3:
            sys.exit(f"gen_lbist_taps: W={width} chain {chain} repeats a tap")
        vector = sum(1 << tap for tap in triple)
        for shift in range(MAX_SHIFT):
            other = seen.get(vector)
            if other is not None and other[0] != chain:
                sys.exit(f"gen_lbist_taps: W={width} chains {other[0]} and {chain} "
                         f"are {abs(shift - other[1])} steps apart")
            seen.setdefault(vector, (chain, shift))
            vector = step_vector(vector, low, top)


def emit(polys, tables):
    lines = [
        "// Logic BIST polynomials and phase-shifter taps",
        "// Generated by scripts/gen_lbist_taps.py, do not edit",
        "",
        "package obm_lbist_taps_pkg;",
        "",
        "  // Characteristic polynomials without the x^W term, bit i is the x^i coefficient",
    ]
    for width in WIDTHS:
        value = polys[width] & ((1 << width) - 1)
        lines.append(f"  localparam logic [127:0] OBL_POLY_{width} = 128'h{value:032x};")
    lines.append("")
    lines.append("  // Three ring taps per chain, one table per ring width")
    lines.append("  typedef logic [6:0] obl_tap_t[3];")
    for width in WIDTHS:
        lines.append(f"  localparam obl_tap_t OBL_TAPS_{width}[{MAX_CHAINS}] = '{{")
        entries = [f"'{{{a}, {b}, {c}}}" for a, b, c in tables[width]]
        for start in range(0, MAX_CHAINS, 6):
            chunk = ", ".join(entries[start:start + 6])
            tail = "," if start + 6 < MAX_CHAINS else ""
            lines.append(f"      {chunk}{tail}")
        lines.append("  };")
    lines.append("")
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/obm_lbist_taps_pkg.sv")
    args = parser.parse_args()

    polys, tables = {}, {}
    for width in WIDTHS:
        check_factors(width)
        polys[width] = find_poly(width)
        tables[width] = draw_taps(width, polys[width])
        check_separation(width, polys[width], tables[width])
        terms = [i for i in range(width, -1, -1) if polys[width] >> i & 1]
        print(f"gen_lbist_taps: W={width} polynomial "
              + " + ".join(f"x^{i}" if i > 1 else ("x" if i else "1") for i in terms)
              + f", {MAX_CHAINS} chains separated by at least {MAX_SHIFT} steps")
    with open(args.out, "w") as handle:
        handle.write(emit(polys, tables))
    print(f"gen_lbist_taps: wrote {args.out}")


if __name__ == "__main__":
    main()
