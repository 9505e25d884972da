import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "qrd_post"))

import pre  # noqa: E402

if __name__ == "__main__":
    pre.generate(sys.argv[1], max_streams=2, max_rx=2, seed=pre.SEED + 1)
