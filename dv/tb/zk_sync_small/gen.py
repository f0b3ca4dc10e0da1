#!/usr/bin/env python3
"""Small-build tests of zk_sync, made by dv/tb/zk_sync/gen.py."""

import pathlib
import subprocess
import sys

GEN = pathlib.Path(__file__).resolve().parent.parent / "zk_sync" / "gen.py"
sys.exit(subprocess.call([sys.executable, str(GEN), *sys.argv[1:], "--build", "small"]))
