#!/usr/bin/env python3
# Frame error rates of the RTL against the float model

"""Compare RTL and float frame errors on the same frames at each raw BER.

Arguments are triples BER FLOAT_RESULTS RTL_RESULTS. A frame is in error
when its payload_ok column is 0. The check passes at a BER when the RTL
frame-error count is at most 1.5 times the float count and both files cover
the same frames.
"""

import sys

LIMIT = 1.5


def read(path):
    verdicts = {}
    with open(path, encoding="ascii") as text:
        for line in text:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            verdicts[int(fields[0])] = int(fields[-1])
    return verdicts


def main():
    args = sys.argv[1:]
    if not args or len(args) % 3:
        sys.exit("usage: compare.py BER FLOAT_RESULTS RTL_RESULTS ...")
    failures = 0
    print(f"{'raw BER':>8} {'frames':>7} {'float errors':>13} "
          f"{'RTL errors':>11} {'float FER':>10} {'RTL FER':>9} verdict")
    for i in range(0, len(args), 3):
        ber, float_path, rtl_path = args[i:i + 3]
        floats = read(float_path)
        rtl = read(rtl_path)
        if not floats or set(floats) != set(rtl):
            print(f"{ber:>8} frame sets differ: {len(floats)} float, "
                  f"{len(rtl)} RTL")
            failures += 1
            continue
        frames = len(floats)
        float_errors = sum(1 for v in floats.values() if v == 0)
        rtl_errors = sum(1 for v in rtl.values() if v == 0)
        ok = rtl_errors <= LIMIT * float_errors
        failures += not ok
        print(f"{ber:>8} {frames:>7} {float_errors:>13} {rtl_errors:>11} "
              f"{float_errors / frames:>10.4f} {rtl_errors / frames:>9.4f} "
              f"{'PASS' if ok else 'FAIL'}")
    print(f"{len(args) // 3 - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
