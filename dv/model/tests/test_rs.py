#!/usr/bin/env python3
"""RS(204,188) encoder and decoder against reedsolo."""

import numpy as np
import reedsolo

from common import Checker

from zkmodel import rs


def main():
    chk = Checker("test_rs")
    rng = np.random.default_rng(5)
    codec = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2)

    data = rng.integers(0, 256, (300, 188), dtype=np.uint8)
    words = rs.encode(data)
    same = all(bytes(words[k]) == bytes(codec.encode(bytes(data[k]))) for k in range(len(data)))
    chk.check(same, "encoder differs from reedsolo")
    chk.check(not rs.syndromes(words).any(), "codewords have non-zero syndromes")

    counts = {"exact": 0, "flagged": 0, "agree": 0}
    for trial in range(600):
        k = trial % len(data)
        errors = trial % 17
        word = words[k].copy()
        pos = rng.choice(204, errors, replace=False)
        word[pos] ^= rng.integers(1, 256, errors, dtype=np.uint8)
        mine, corrected = rs.decode_one(word)
        try:
            ref = bytes(codec.decode(bytes(word))[0])
        except reedsolo.ReedSolomonError:
            ref = None
        if errors <= 8:
            chk.check(corrected == errors and np.array_equal(mine, data[k]),
                      f"trial {trial}: {errors} errors not corrected ({corrected})")
            chk.check(ref == bytes(data[k]), f"trial {trial}: reedsolo disagrees on {errors} errors")
            counts["exact"] += 1
        else:
            if corrected < 0:
                counts["flagged"] += 1
                chk.check(ref is None or ref != bytes(data[k]),
                          f"trial {trial}: flagged a word reedsolo decoded to the sent data")
            else:
                chk.check(ref == bytes(mine), f"trial {trial}: {errors} errors, decoders disagree")
                counts["agree"] += 1
            chk.check(ref is not None or corrected < 0,
                      f"trial {trial}: reedsolo failed but the model returned data")

    batch = words[:40].copy()
    for k in range(40):
        pos = rng.choice(204, k % 9, replace=False)
        batch[k, pos] ^= 0x5A
    out, corr = rs.decode(batch)
    chk.check(np.array_equal(out, data[:40]), "batch decode wrong")
    chk.check(list(corr) == [k % 9 for k in range(40)], "batch correction counts wrong")
    print(f"corrected within t: {counts['exact']}, flagged beyond t: {counts['flagged']}, "
          f"decoded beyond t in agreement with reedsolo: {counts['agree']}")
    chk.check(counts["flagged"] > 0, "no word beyond t was flagged")
    chk.finish()


if __name__ == "__main__":
    main()
