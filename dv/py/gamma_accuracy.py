#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import gamma_tables

LIMIT_LSB = 1.0


def worst_error(name, table):
    bases, slopes, zero = table
    codes = np.arange(4096, dtype=np.int64)
    exact = gamma_tables.target(gamma_tables.CURVES[name], codes << 4) / 8.0
    output = gamma_tables.evaluate(codes << 4, bases, slopes, zero) / 8.0
    error = np.abs(output - exact)
    worst = int(np.argmax(error))
    return float(error[worst]), worst, float(exact[worst]), float(output[worst])


def main():
    parser = argparse.ArgumentParser(description="gamma error at 12 bits against double precision")
    parser.add_argument("--limit", type=float, default=LIMIT_LSB)
    arguments = parser.parse_args()

    tables = gamma_tables.build_all()
    failed = 0
    for name in ("bt709", "power_2.4"):
        index = gamma_tables.TABLE_CURVES.index(name)
        error, code, exact, output = worst_error(name, tables[index])
        verdict = "pass" if error <= arguments.limit else "FAIL"
        print(f"{name}: worst error {error:.4f} LSB at code {code} "
              f"(exact {exact:.4f}, table {output:.4f}) {verdict}")
        failed += error > arguments.limit
    print(f"gamma_accuracy: {2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
