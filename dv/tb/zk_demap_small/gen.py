#!/usr/bin/env python3
"""Small-build tests share the zk_demap generator."""

import pathlib
import runpy

runpy.run_path(str(pathlib.Path(__file__).resolve().parents[1] / "zk_demap" / "gen.py"), run_name="__main__")
