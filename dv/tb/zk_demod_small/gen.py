#!/usr/bin/env python3
"""The small-build tests share the zk_demod generator."""

import pathlib
import runpy

runpy.run_path(str(pathlib.Path(__file__).resolve().parent.parent / "zk_demod" / "gen.py"),
               run_name="__main__")
