#!/usr/bin/env python3
"""Small-build tests of zk_chest: the zk_chest generator with its small_* tests."""

import pathlib
import runpy
import sys

sys.argv[0] = str(pathlib.Path(__file__).resolve().parents[1] / "zk_chest" / "gen.py")
runpy.run_path(sys.argv[0], run_name="__main__")
