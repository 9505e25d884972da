import filecmp
import os
import subprocess
import sys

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


if __name__ == "__main__":
    main()
