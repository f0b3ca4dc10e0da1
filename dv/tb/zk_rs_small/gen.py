#!/usr/bin/env python3
"""Small-build tests share the zk_rs generator."""

import pathlib
import runpy

runpy.run_path(str(pathlib.Path(__file__).resolve().parents[1] / "zk_rs" / "gen.py"), run_name="__main__")
