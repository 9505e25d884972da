import filecmp
import os
import subprocess
import sys
from fractions import Fraction

WIDE_QUOTIENT_BITS = 28
WIDE_CORRECTION = 3
REFINE_QUOTIENT_BITS = 34
REFINE_CORRECTION_BITS = 8
REFINE_TAKEN_BITS = 14
REFINE_BIAS = Fraction(1, 32)
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    fresh = os.path.join(out, "hl_recip_seed.v")
    subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "gen_recip_seed.py"), fresh], check=True)
    if not filecmp.cmp(fresh, os.path.join(ROOT, "rtl", "hl_recip_seed.v"), shallow=False):
        print("rtl/hl_recip_seed.v differs from the generator output")
        sys.exit(1)
    print("seed table matches its generator")
    check_wide()
    check_refine()


def check_wide():
    # Quotients of 26 to 28 bits correct by up to three, so the shortfall must stay below four.
    sys.path.insert(0, os.path.join(ROOT, "scripts"))
    import gen_recip_seed as gen
    scale = 1 << (gen.CELL_BITS + gen.SEED_BITS)
    table = [gen.fit(index) for index in range(1 << gen.INDEX_BITS)]
    worst = Fraction(0)
    lowest = highest = 0
    for index, (base, slope) in enumerate(table):
        low, high = gen.error_range(index, base, gen.drops(slope))
        lowest = min(lowest, low)
        highest = max(highest, high)
        start = Fraction((1 << gen.INDEX_BITS) + index, 1 << gen.INDEX_BITS)
        worst = max(worst, Fraction(max(high, -low), scale) ** 2 / start)
    for quotient_bits in range(26, WIDE_QUOTIENT_BITS + 1):
        shortfall = worst * (1 << quotient_bits) + Fraction(1, 1 << gen.EXTRA_BITS) + 1
        if shortfall >= WIDE_CORRECTION + 1:
            print("shortfall %.3f at %d quotient bits" % (float(shortfall), quotient_bits))
            sys.exit(1)
        kept = quotient_bits + gen.EXTRA_BITS
        bits = max(kept - gen.ADJUST_CUT, gen.ADJUST_MIN_BITS)
        if Fraction(lowest, scale) * (1 << kept) - 1 < -(1 << (bits - 1)) or \
                Fraction(highest, scale) * (1 << kept) > (1 << (bits - 1)) - 1:
            print("Newton adjustment overflows at %d quotient bits" % quotient_bits)
            sys.exit(1)
    print("wide quotients up to %d bits fall short by %.3f at most" % (WIDE_QUOTIENT_BITS, float(shortfall)))


def check_refine():
    # Above 28 quotient bits the remainder quotient x, below the shortfall, is estimated as
    # top * y0 - 2^-5 from its top bits. The estimate must stay in (x - 1, x].
    sys.path.insert(0, os.path.join(ROOT, "scripts"))
    import gen_recip_seed as gen
    scale = 1 << (gen.CELL_BITS + gen.SEED_BITS)
    table = [gen.fit(index) for index in range(1 << gen.INDEX_BITS)]
    worst = Fraction(0)
    lowest = highest = 0
    for index, (base, slope) in enumerate(table):
        low, high = gen.error_range(index, base, gen.drops(slope))
        lowest = min(lowest, low)
        highest = max(highest, high)
        start = Fraction((1 << gen.INDEX_BITS) + index, 1 << gen.INDEX_BITS)
        worst = max(worst, Fraction(max(high, -low), scale) ** 2 / start)
    shortfall = worst * (1 << REFINE_QUOTIENT_BITS) + Fraction(1, 1 << gen.EXTRA_BITS) + 1
    if shortfall >= 1 << (REFINE_CORRECTION_BITS - 1):
        print("refined shortfall %.3f past the remainder bits" % float(shortfall))
        sys.exit(1)
    # truncation to the top bits of remainder - 1 loses below one unit of 2^-(taken - correction + 1)
    cut = Fraction(1, 1 << (REFINE_TAKEN_BITS - REFINE_CORRECTION_BITS + 1)) + Fraction(1, 1 << 14)
    over = shortfall * Fraction(-lowest, scale) - REFINE_BIAS
    under = shortfall * Fraction(highest, scale) + cut + REFINE_BIAS
    if over > 0 or under >= 1:
        print("refined estimate leaves its range: over %.4f under %.4f" % (float(over), float(under)))
        sys.exit(1)
    print("refined quotients up to %d bits fall short by %.3f, estimate within %.4f below" %
          (REFINE_QUOTIENT_BITS, float(shortfall), float(under)))


if __name__ == "__main__":
    main()
