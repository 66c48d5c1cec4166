#!/usr/bin/env python3
"""Random GCM line cases for crypto_ref.py --in, with line indices inside a region."""

import argparse
import random


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--line-bits", type=int, required=True)
    args = parser.parse_args()

    # One key for every case
    rng = random.Random(args.seed)
    key = rng.getrandbits(256)
    for _ in range(args.count):
        line = rng.getrandbits(args.line_bits)
        major = rng.getrandbits(49)
        minor = rng.getrandbits(7)
        plaintext = rng.getrandbits(512)
        print(f"{key:064x} {line:010x} {major:013x} {minor:02x} {plaintext:0128x}")


if __name__ == "__main__":
    main()
