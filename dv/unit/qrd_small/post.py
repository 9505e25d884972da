import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qrd"))

import post

if __name__ == "__main__":
    sys.exit(post.main())
