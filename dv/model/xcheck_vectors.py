#!/usr/bin/env python3
# ============================================================================
# xcheck_vectors.py : cross-check vectors, symbol tags, short resampler plans
# ============================================================================

import argparse
import os
import sys

import numpy as np

import gen_vectors
from pcpm_model import channel, cpm, mf, rsmp

DEFAULTS = {"mf": 2400, "rsmp": 60}
RSMP_SEGMENTS = [(5.0, 1, rsmp.HB_BYPASS, 0.0), (7.9, 1, rsmp.HB_FILTER, 0.0), (11.0, 1, rsmp.HB_DECIM, 0.0),
                 (15.8, 2, rsmp.HB_FILTER, 0.0), (444.0, 37, rsmp.HB_DECIM, 0.0), (4.0, 1, rsmp.HB_BYPASS, 100.0),
                 (4.0, 1, 3, -100.0)]


def rsmp_generate(out, seed, symbols):
    """The rate plans of gen_vectors.py with fewer symbols per segment.

    The generator there writes at least 400 symbols per plan, which at
    444 samples per symbol is several megabytes of input.
    """
    rng = np.random.default_rng(seed)
    rows = gen_vectors.rsmp_rows(rng, RSMP_SEGMENTS, symbols)
    path = os.path.join(out, "rsmp_in.txt")
    gen_vectors.write_lines(path, gen_vectors.RSMP_HEADER, rows)
    return [path]


def parity_tags(path):
    """The tag of every emitted symbol, one row per symbol, for tb_x_mf."""
    rows = []
    model, index_set = mf.MatchedFilter(0), 0
    written = [0]

    def flush():
        rows.extend((index_set, s.sym_id, s.parity, s.sym_id) for s in model.symbols[written[0]:])
        written[0] = len(model.symbols)

    for row in gen_vectors.read_lines(path):
        if row[0] in ("P", "C"):
            flush()
            if row[0] == "P":
                index_set = int(row[1])
            model.commit(index_set)
        elif row[0] == "S":
            model.sample(*(int(v) for v in row[1:]))
    flush()
    gen_vectors.write_lines(os.path.join(os.path.dirname(path), "mf_tags.txt"),
                            "set model_sym_id parity tag (bit 0 = parity)", rows)
    return f"mf_tags.txt: {len(rows)} symbols"


def main():
    parser = argparse.ArgumentParser(description="Write the cross-check vectors of one unit")
    parser.add_argument("--unit", required=True, choices=sorted(gen_vectors.GENERATORS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, help="stream length (symbols per rate plan for rsmp)")
    args = parser.parse_args()
    length = args.length or DEFAULTS.get(args.unit, 20000)
    os.makedirs(args.out, exist_ok=True)
    generate = rsmp_generate if args.unit == "rsmp" else gen_vectors.GENERATORS[args.unit]
    for path in generate(args.out, args.seed, length):
        print(gen_vectors.REPLAYS[args.unit](path, args.out))
        if args.unit == "mf":
            print(parity_tags(path))
    return 0


if __name__ == "__main__":
    sys.exit(main())
