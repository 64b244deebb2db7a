#!/usr/bin/env python3
# Channel LLRs of seven-strobe soft reads

"""Turn soft index counts of a calibration dump into an LLR file.

The float LLR of soft index i is ln(P(i | 0) / P(i | 1)), estimated from the
counts with half a count added to each cell. The 5-bit value is
round(c x L(i)) clipped to [-16, 15], with c = 15 / max |L(i)|, so that the
most confident index takes the largest positive code.
"""

import argparse
import math
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("counts")
    parser.add_argument("out")
    args = parser.parse_args()

    rows = {}
    with open(args.counts, encoding="ascii") as text:
        for line in text:
            fields = line.split()
            if fields and fields[0] in ("bit0", "bit1"):
                rows[fields[0]] = [int(v) for v in fields[1:]]
    if set(rows) != {"bit0", "bit1"} or len(rows["bit0"]) != 8:
        sys.exit(f"{args.counts}: no counts for both bit values")

    zeros = sum(rows["bit0"])
    ones = sum(rows["bit1"])
    llr = [math.log(((a + 0.5) / zeros) / ((b + 0.5) / ones))
           for a, b in zip(rows["bit0"], rows["bit1"])]
    scale = 15.0 / max(abs(v) for v in llr)
    fixed = [max(-16, min(15, int(math.floor(scale * v + 0.5)))) for v in llr]
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"# LLRs of {args.counts}, written by dv/accuracy/llr_table.py\n")
        out.write("float " + " ".join(f"{v:.5f}" for v in llr) + "\n")
        out.write("fixed " + " ".join(str(v) for v in fixed) + "\n")
        out.write(f"scale {scale:.5f}\n")
    print(f"{args.out}: float " + " ".join(f"{v:.2f}" for v in llr) +
          ", fixed " + " ".join(str(v) for v in fixed), flush=True)


if __name__ == "__main__":
    main()
