#!/usr/bin/env python3
# Floating-point normalized min-sum model

"""Decode soft frame files with float messages and float channel LLRs.

The schedule is the soft decoder's: block rows in load order, each a layer,
with the same normalization factor, iteration limit and clean-iteration stop.
Messages and the APP are float64 and never saturate. A frame is in error when
it does not converge or its payload differs from the encoded one. With
--fixed the frames go through the integer model of gen_soft_cases.py with
the 5-bit LLRs of the frame file instead, which predicts the RTL.
"""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "gen"))

import gen_soft_cases as gs  # noqa: E402


def read_frames(path, profile):
    """Yield (cw_index, strobes, limit, norm, llr, index) of a .sfr file."""
    with open(path, encoding="ascii") as text:
        if not text.readline().startswith("#"):
            sys.exit(f"{path}: missing generated-by line")
        head = text.readline().split()
        count, beats = int(head[1]), int(head[3])
        for _ in range(count):
            fields = text.readline().split()
            values = [int(v) for v in fields[1:13]]
            index = np.zeros(profile.n, np.int64)
            for plane in range(3):
                raw = bytearray()
                for _ in range(beats):
                    raw += bytes.fromhex(text.readline().strip())[::-1]
                bits = np.unpackbits(np.frombuffer(bytes(raw), np.uint8),
                                     bitorder="little")[:profile.n]
                index |= bits.astype(np.int64) << plane
            yield values[0], values[1], values[2], values[3], values[4:], index


def float_decode(profile, layers, app, limit, alpha):
    """Return (converged, iterations, decisions)."""
    app = app.astype(np.float64).copy()
    messages = [np.zeros(bits.shape) for bits in layers.rows]
    iteration = 0
    clean = False
    while iteration < limit and not clean:
        iteration += 1
        clean = True
        for bits, old in zip(layers.rows, messages):
            seen = app[bits]
            if np.bitwise_xor.reduce(seen < 0, axis=0).any():
                clean = False
            q = seen - old
            size = np.abs(q)
            first = np.argmin(size, axis=0)
            lane = np.arange(size.shape[1])
            m1 = size[first, lane]
            rest = size.copy()
            rest[first, lane] = np.inf
            m2 = rest.min(axis=0)
            negative = q < 0
            product = np.bitwise_xor.reduce(negative, axis=0)
            magnitude = np.broadcast_to(alpha * m1, q.shape).copy()
            magnitude[first, lane] = alpha * m2
            new = np.where(negative ^ product, -magnitude, magnitude)
            written = q + new
            if ((written < 0) != (seen < 0)).any():
                clean = False
            app[bits] = written
            old[...] = new
    x = (app < 0).astype(np.uint8)
    return not profile.syndrome(x).any(), iteration, x


def load_llr(path):
    """Float LLR per soft index from the LLR file of the frame dump."""
    with open(path, encoding="ascii") as text:
        for line in text:
            if line.startswith("float"):
                return np.array([float(v) for v in line.split()[1:]])
    sys.exit(f"{path}: no float line")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", default=str(HERE.parent / "tests" / "cases"))
    parser.add_argument("--profile", default="ent_z256")
    parser.add_argument("--frames", required=True)
    parser.add_argument("--llr", required=True, help="LLR file of the dump")
    parser.add_argument("--results", required=True)
    parser.add_argument("--fixed", action="store_true")
    args = parser.parse_args()

    cases = pathlib.Path(args.cases)
    profile = gs.load_profile(cases / f"{args.profile}.prof")
    words = gs.load_codewords(cases / f"{args.profile}.cw", profile)
    layers = gs.Layers(profile)
    if min(bits.shape[0] for bits in layers.rows) < 2:
        sys.exit(f"{args.profile}: a block row of one circulant")
    table = load_llr(args.llr)
    errors = 0
    frames = 0
    with open(args.results, "w", encoding="ascii") as out:
        out.write("# frame cw converged iterations payload_ok\n")
        for number, (cw, strobes, limit, norm, fixed, index) in enumerate(
                read_frames(args.frames, profile)):
            if strobes != 7:
                sys.exit("the float model takes seven-strobe frames only")
            if args.fixed:
                conv, iters, _, _, x = gs.soft_decode(profile, layers, index, 7,
                                                      fixed, limit, norm)
            else:
                conv, iters, x = float_decode(profile, layers, table[index],
                                              limit, norm / 16.0)
            good = conv and (x[:profile.k] == words[cw][:profile.k]).all()
            errors += not good
            frames += 1
            out.write(f"{number} {cw} {int(conv)} {iters} {int(good)}\n")
            if frames % 100 == 0:
                print(f"{args.frames}: {frames} frames, {errors} errors",
                      flush=True)
    print(f"{args.frames}: {frames} frames, {errors} frame errors, "
          f"FER {errors / max(frames, 1):.4f}", flush=True)


if __name__ == "__main__":
    main()
