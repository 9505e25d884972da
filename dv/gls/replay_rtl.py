#!/usr/bin/env python3

import sys

import run

if __name__ == "__main__":
    sys.exit(0 if run.replay_rtl(sys.argv[1], sys.argv[2:]) else 1)
