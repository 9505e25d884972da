import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("lin_pre", os.path.join(HERE, "..", "lin", "pre.py"))
LIN = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(LIN)

if __name__ == "__main__":
    LIN.main(sys.argv[1], max_streams=2)
