#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy.optimize import linear_sum_assignment


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("matrix_file")
    parser.add_argument("--target", type=float, default=0.85)
    args = parser.parse_args()

    raw = np.fromfile(args.matrix_file, dtype="<i4")
    if raw.size < 2:
        print("FAIL matching ratio: empty matrix file")
        return 1
    count, ports = int(raw[0]), int(raw[1])
    record = ports * ports + ports
    if raw.size != 2 + count * record:
        print("FAIL matching ratio: matrix file size does not match its header")
        return 1
    body = raw[2:].reshape(count, record)
    keys = body[:, : ports * ports].reshape(count, ports, ports).astype(np.int64)
    matchings = body[:, ports * ports :]

    ratios = np.empty(count)
    sizes = np.empty(count, dtype=np.int64)
    for index in range(count):
        weights = keys[index]
        rows, cols = linear_sum_assignment(weights, maximize=True)
        best = weights[rows, cols].sum()

        inputs = np.flatnonzero(matchings[index] >= 0)
        outputs = matchings[index][inputs]
        if np.unique(outputs).size != outputs.size or np.any(outputs >= ports):
            print(f"FAIL matching ratio: matrix {index} has an invalid matching")
            return 1
        matched = weights[inputs, outputs].sum()
        ratios[index] = matched / best if best > 0 else 1.0
        sizes[index] = inputs.size

    mean = ratios.mean()
    verdict = "PASS" if mean >= args.target else "FAIL"
    print(
        f"{verdict} matching ratio: mean matched/maximum weight {mean:.4f} "
        f"(min {ratios.min():.4f}, mean size {sizes.mean():.2f} of {ports}) "
        f"over {count} matrices, target {args.target:.2f}"
    )
    return 0 if mean >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
