import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qrd_core"))

import post  # noqa: E402

if __name__ == "__main__":
    sys.exit(post.main(streams=2))
