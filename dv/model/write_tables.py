#!/usr/bin/env python3
"""Write the APB load file of every table, with the slot map of a case."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zkmodel import apb, tables  # noqa: E402
from make_case import load_case, switch_config  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="load file to write")
    parser.add_argument("--case", help="case whose slot map is loaded")
    parser.add_argument("--bank", type=int, default=0,
                        help="slot-map bank of the case's first set, the other for a switch")
    args = parser.parse_args()
    case, cfg = load_case(args.case) if args.case else (None, None)
    contents = apb.all_tables(cfg, args.bank)
    if case is not None and switch_config(case)[1] is not None:
        after = tables.slot_map(switch_config(case)[1])
        contents["TABLE_SLOT_MAP"] += [(8192 * (1 - args.bank) + s, int(v))
                                       for s, v in enumerate(after)]
    title = f"tables from the model{', slot map of ' + pathlib.Path(args.case).name if args.case else ''}"
    apb.write_load_file(args.out, contents, title)


if __name__ == "__main__":
    main()
