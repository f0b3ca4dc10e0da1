#!/usr/bin/env python3
"""Small-build tests of zk_tmcc: the zk_tmcc generator with 24 AC carriers."""

import pathlib
import runpy
import sys

sys.argv[0] = str(pathlib.Path(__file__).resolve().parents[1] / "zk_tmcc" / "gen.py")
runpy.run_path(sys.argv[0], run_name="__main__")
