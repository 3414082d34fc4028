#!/usr/bin/env python3
"""Rank of H and encoder check for every rate and lifting size, over GF(2) with galois."""

import os
import sys

import galois
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from hhb_model import codes  # noqa: E402

GF2 = galois.GF(2)
WORDS = 20


def main():
    rng = np.random.default_rng(7)
    failures = 0
    for rate in range(4):
        for z in codes.Z_OF_ZSEL:
            h = GF2(codes.parity_check_matrix(rate, z))
            rank = np.linalg.matrix_rank(h)
            n, k = codes.code_size(rate, z)
            infos = [rng.integers(0, 2, k).astype(np.uint8) for _ in range(WORDS)]
            words = [codes.encode(info, rate, z) for info in infos]
            held = all(not (h @ GF2(word)).any() for word in words)
            systematic = all(np.array_equal(w[:k], i) for w, i in zip(words, infos))
            ok = rank == h.shape[0] and rank == n - k and held and systematic
            failures += not ok
            print("%s rate %d Z %3d: rank %d of %d, %d encoded words %s H" % (
                "PASS" if ok else "FAIL", rate, z, rank, h.shape[0], WORDS,
                "satisfy" if held else "violate"))
    print("%d passed, %d failed" % (12 - failures, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
