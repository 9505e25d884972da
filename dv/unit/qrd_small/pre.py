import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qrd"))

import pre

if __name__ == "__main__":
    pre.main(max_streams=2, max_rx=2)
