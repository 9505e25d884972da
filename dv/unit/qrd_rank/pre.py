import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qrd"))

import pre

if __name__ == "__main__":
    pre.main(build_sets=pre.hl_qr_cases.rank_threshold_sets, seed=20419)
