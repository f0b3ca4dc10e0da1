#!/usr/bin/env python3
"""Small-build tests of zk_pilot: the zk_pilot generator with the small FFT sizes."""

import pathlib
import runpy
import sys

sys.argv[0] = str(pathlib.Path(__file__).resolve().parents[1] / "zk_pilot" / "gen.py")
runpy.run_path(sys.argv[0], run_name="__main__")
