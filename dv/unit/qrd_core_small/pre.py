import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qrd_core"))

import pre  # noqa: E402

if __name__ == "__main__":
    pre.main(streams=2, lanes=2)
