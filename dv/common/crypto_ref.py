#!/usr/bin/env python3
"""Crypto reference vectors for Esbjerg-IME, taken from Python's cryptography package.

Usage:
    crypto_ref.py COMMAND [--count N] [--seed S] [--in FILE] [--out PREFIX] [--FIELD HEX ...]

Commands, with their input fields and then their output fields:

    aes      key block                      -> cipher
    gcm      key line major minor plaintext -> iv mask pad1 pad2 pad3 pad4 ciphertext
                                               ghash fulltag tag user
    cmac     key level index child          -> header msg mac entry
    subkeys  key                            -> h k1
    schedule key                            -> rounds
    powers   key                            -> h h2 h3 h4 h5 lh

Every case draws its inputs from a generator seeded with --seed. The key is drawn first and
kept for all --count cases, so two commands run with the same seed share one key. An option
named after an input field (for example --key or --minor) fixes that field for every case.
Random CMAC levels are below 10 and random child indices below 2^34.
With --in, each non-blank line of FILE is one case and holds all input fields, in the order
above, as whitespace-separated hex; lines starting with '#' are skipped.

With --out PREFIX, each field goes to PREFIX_<field>.hex with one value a line, line n for
case n, so the files load with $readmemh. Without --out, the cases are printed as
"field value" lines with a blank line between cases.

Every value is unsigned hex, zero-padded to its width, in the bit order of the RTL:

    key                 256 bits, key byte 0 in bits [255:248]
    block cipher mask   128-bit AES or GF(2^128) blocks, byte 0 in bits [127:120]
    pad1..pad4 ghash
    fulltag header mac
    h k1 h2..h5 lh
    rounds              1920 bits, the 15 round keys of AES-256, round key 0 in the top
                        128 bits and each in block order
    iv                  96 bits, {line 40, major 49, minor 7}, the 12 IV bytes big-endian
    line major minor    40, 49 and 7 bits
    plaintext           512 bits, memory byte i in bits [8i+7:8i]
    ciphertext child
    tag                 64 bits, the first 8 bytes of the GCM tag as a big-endian number
    user entry          64 bits, byte i of the tag or MAC in bits [8i+7:8i] (ime_pkg::mac_entry)
    level index         8 and 64 bits, the child's level and index in the CMAC header
    msg                 640 bits, header above child, as aes_req_t.msg for a Cmac request

GF(2^128) values keep GCM's own bit order, so H, H^2 and the rest are simply the 16 bytes of
the block read as a big-endian number.

GCM follows the line format: AES-256-GCM under the given key, no AAD, the 96-bit IV above,
mask = E(IV || 1) and pad k = E(IV || k+1). ghash is S = C1 H^5 + C2 H^4 + C3 H^3 + C4 H^2 +
L H with L = 0x200, and fulltag = S xor mask. CMAC is AES-256-CMAC over the 80-byte message
header || child. k1 is the CMAC subkey K1 = dbl(E(0)) and h = E(0).

Values the package does not expose (pads, mask, GHASH, powers, K1) are derived here from
its AES-ECB and checked against its GCM and CMAC results before anything is written. The
round keys come from the FIPS 197 key expansion written out here, and a block encrypted with
them by the rounds written out here must equal the package's AES-ECB. A
mismatch stops the script with an error and exit status 1.
"""

import argparse
import random
import sys

from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

BLOCK_BYTES = 16
LINE_BYTES = 64
GF_R = 0xE1 << 120
LENGTH_BLOCK = 0x200
MAX_TREE_LEVELS = 9

# Field name -> width in bits
WIDTHS = {
    "key": 256, "block": 128, "cipher": 128,
    "line": 40, "major": 49, "minor": 7, "iv": 96,
    "plaintext": 512, "ciphertext": 512, "child": 512,
    "mask": 128, "pad1": 128, "pad2": 128, "pad3": 128, "pad4": 128,
    "ghash": 128, "fulltag": 128, "tag": 64, "user": 64,
    "level": 8, "index": 64, "header": 128, "msg": 640, "mac": 128, "entry": 64,
    "h": 128, "k1": 128, "h2": 128, "h3": 128, "h4": 128, "h5": 128, "lh": 128,
    "rounds": 1920,
}


class CheckError(Exception):
    pass


def check(condition, what):
    if not condition:
        raise CheckError(what)


# AES and GF(2^128) helpers on big-endian block integers

def aes_ecb(key, block_int):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    out = encryptor.update(block_int.to_bytes(BLOCK_BYTES, "big")) + encryptor.finalize()
    return int.from_bytes(out, "big")


def gf_mul(x, y):
    """GCM multiply, bit 0 of the field is the MSB of byte 0."""
    z = 0
    v = y
    for i in range(127, -1, -1):
        if (x >> i) & 1:
            z ^= v
        v = (v >> 1) ^ GF_R if v & 1 else v >> 1
    return z


def dbl(value):
    value <<= 1
    if value >> 128:
        value = (value ^ 0x87) & ((1 << 128) - 1)
    return value


def line_blocks(data):
    return [int.from_bytes(data[16 * b:16 * b + 16], "big") for b in range(4)]


def blocks_bytes(blocks):
    return b"".join(b.to_bytes(BLOCK_BYTES, "big") for b in blocks)


def mem_int(data):
    """A line in memory byte order as the RTL's 512-bit vector."""
    return int.from_bytes(data, "little")


def mem_bytes(value, length):
    return value.to_bytes(length, "little")


def ghash_powers(h):
    powers = [h]
    for _ in range(4):
        powers.append(gf_mul(powers[-1], h))
    return powers  # H, H^2 .. H^5


def ghash_line(ciphertext, h):
    powers = ghash_powers(h)
    c = line_blocks(ciphertext)
    s = gf_mul(LENGTH_BLOCK, h)
    for b in range(4):
        s ^= gf_mul(c[b], powers[4 - b])
    return s


def cmac_by_chain(key, message):
    """CMAC over whole blocks, chained by hand from AES-ECB with K1 on the last block."""
    k1 = dbl(aes_ecb(key, 0))
    chain = 0
    count = len(message) // BLOCK_BYTES
    for b in range(count):
        block = int.from_bytes(message[16 * b:16 * b + 16], "big")
        if b == count - 1:
            block ^= k1
        chain = aes_ecb(key, chain ^ block)
    return chain


def package_cmac(key, message):
    mac = cmac.CMAC(algorithms.AES(key))
    mac.update(message)
    return int.from_bytes(mac.finalize(), "big")


def package_gcm(key, iv_bytes, plaintext):
    encryptor = Cipher(algorithms.AES(key), modes.GCM(iv_bytes)).encryptor()
    ciphertext = encryptor.update(plaintext) + encryptor.finalize()
    return ciphertext, encryptor.tag


def gf8_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a = ((a << 1) ^ 0x11B) if a & 0x80 else a << 1
        b >>= 1
    return product


def sbox_table():
    table = []
    for value in range(256):
        inverse = next((y for y in range(1, 256) if gf8_mul(value, y) == 1), 0)
        result = 0x63
        for shift in range(5):
            result ^= ((inverse << shift) | (inverse >> (8 - shift))) & 0xFF
        table.append(result)
    return table


SBOX = sbox_table()


def expand_key(key):
    """FIPS 197 key expansion of a 32-byte key into 15 round keys of 16 bytes."""
    words = [list(key[4 * i:4 * i + 4]) for i in range(8)]
    rcon = 1
    for i in range(8, 60):
        temp = list(words[i - 1])
        if i % 8 == 0:
            temp = [SBOX[b] for b in temp[1:] + temp[:1]]
            temp[0] ^= rcon
            rcon = gf8_mul(rcon, 2)
        elif i % 8 == 4:
            temp = [SBOX[b] for b in temp]
        words.append([a ^ b for a, b in zip(words[i - 8], temp)])
    return [bytes(sum(words[4 * r:4 * r + 4], [])) for r in range(15)]


def encrypt_with(round_keys, block):
    """AES encryption of 16 bytes from given round keys, state in FIPS 197 column order."""
    state = [b ^ k for b, k in zip(block, round_keys[0])]
    for r in range(1, 15):
        state = [SBOX[b] for b in state]
        state = [state[4 * ((c + row) % 4) + row] for c in range(4) for row in range(4)]
        if r != 14:
            mixed = []
            for c in range(4):
                col = state[4 * c:4 * c + 4]
                for row in range(4):
                    mixed.append(gf8_mul(col[row], 2) ^ gf8_mul(col[(row + 1) % 4], 3)
                                 ^ col[(row + 2) % 4] ^ col[(row + 3) % 4])
            state = mixed
        state = [b ^ k for b, k in zip(state, round_keys[r])]
    return bytes(state)


def key_bytes(case):
    return case["key"].to_bytes(32, "big")


# Commands

def run_aes(case):
    key = key_bytes(case)
    cipher = aes_ecb(key, case["block"])
    decryptor = Cipher(algorithms.AES(key), modes.ECB()).decryptor()
    back = decryptor.update(cipher.to_bytes(BLOCK_BYTES, "big")) + decryptor.finalize()
    check(int.from_bytes(back, "big") == case["block"], "AES decrypt does not invert encrypt")
    return {"cipher": cipher}


def run_gcm(case):
    key = key_bytes(case)
    iv = (case["line"] << 56) | (case["major"] << 7) | case["minor"]
    iv_bytes = iv.to_bytes(12, "big")
    plaintext = mem_bytes(case["plaintext"], LINE_BYTES)
    ciphertext, full = package_gcm(key, iv_bytes, plaintext)

    counter = [aes_ecb(key, (iv << 32) | j) for j in range(1, 6)]
    mask = counter[0]
    pads = counter[1:]
    derived = blocks_bytes([p ^ c for p, c in zip(line_blocks(plaintext), pads)])
    check(derived == ciphertext, "pads from AES-ECB differ from the GCM ciphertext")

    h = aes_ecb(key, 0)
    s = ghash_line(ciphertext, h)
    fulltag = int.from_bytes(full, "big")
    check(s ^ mask == fulltag, "GHASH from the powers of H differs from the GCM tag")

    return {
        "iv": iv, "mask": mask,
        "pad1": pads[0], "pad2": pads[1], "pad3": pads[2], "pad4": pads[3],
        "ciphertext": mem_int(ciphertext), "ghash": s, "fulltag": fulltag,
        "tag": int.from_bytes(full[:8], "big"), "user": int.from_bytes(full[:8], "little"),
    }


def run_cmac(case):
    key = key_bytes(case)
    header = (case["level"] << 120) | case["index"]
    child = mem_bytes(case["child"], LINE_BYTES)
    message = header.to_bytes(BLOCK_BYTES, "big") + child
    mac = package_cmac(key, message)
    check(cmac_by_chain(key, message) == mac, "CMAC chained from AES-ECB and K1 differs")
    mac_bytes = mac.to_bytes(BLOCK_BYTES, "big")
    return {
        "header": header, "msg": (header << 512) | case["child"], "mac": mac,
        "entry": int.from_bytes(mac_bytes[:8], "little"),
    }


def run_schedule(case, rng):
    key = key_bytes(case)
    round_keys = expand_key(key)
    block = rng.getrandbits(128)
    check(int.from_bytes(encrypt_with(round_keys, block.to_bytes(BLOCK_BYTES, "big")), "big")
          == aes_ecb(key, block), "rounds over the expanded key differ from the package AES")
    return {"rounds": int.from_bytes(b"".join(round_keys), "big")}


def run_subkeys(case, rng):
    key = key_bytes(case)
    h = aes_ecb(key, 0)
    message = rng.randbytes(80)
    check(cmac_by_chain(key, message) == package_cmac(key, message),
          "K1 from AES-ECB does not reproduce the package CMAC")
    return {"h": h, "k1": dbl(h)}


def run_powers(case, rng):
    key = key_bytes(case)
    h = aes_ecb(key, 0)
    powers = ghash_powers(h)
    iv_bytes = rng.randbytes(12)
    ciphertext, full = package_gcm(key, iv_bytes, rng.randbytes(LINE_BYTES))
    iv = int.from_bytes(iv_bytes, "big")
    s = gf_mul(LENGTH_BLOCK, h)
    for b, c in enumerate(line_blocks(ciphertext)):
        s ^= gf_mul(c, powers[4 - b])
    check(s ^ aes_ecb(key, (iv << 32) | 1) == int.from_bytes(full, "big"),
          "powers of H do not reproduce the package GCM tag")
    return {"h": h, "h2": powers[1], "h3": powers[2], "h4": powers[3], "h5": powers[4],
            "lh": gf_mul(LENGTH_BLOCK, h)}


COMMANDS = {
    "aes": (["key", "block"], ["cipher"], run_aes),
    "gcm": (["key", "line", "major", "minor", "plaintext"],
            ["iv", "mask", "pad1", "pad2", "pad3", "pad4", "ciphertext", "ghash", "fulltag",
             "tag", "user"], run_gcm),
    "cmac": (["key", "level", "index", "child"], ["header", "msg", "mac", "entry"], run_cmac),
    "subkeys": (["key"], ["h", "k1"], run_subkeys),
    "schedule": (["key"], ["rounds"], run_schedule),
    "powers": (["key"], ["h", "h2", "h3", "h4", "h5", "lh"], run_powers),
}

# Random draws that stay inside the formats (levels and indices a tree can have)
DRAW_LIMITS = {"level": MAX_TREE_LEVELS + 1, "index": 1 << 34}


def parse_hex(field, text):
    value = int(text, 16)
    if value >> WIDTHS[field]:
        raise ValueError(f"{field} value {text} is wider than {WIDTHS[field]} bits")
    return value


def draw(rng, field):
    if field in DRAW_LIMITS:
        return rng.randrange(DRAW_LIMITS[field])
    return rng.getrandbits(WIDTHS[field])


def make_cases(args, inputs, rng):
    if args.infile:
        cases = []
        with open(args.infile, encoding="ascii") as handle:
            for number, text in enumerate(handle, 1):
                words = text.split()
                if not words or words[0].startswith("#"):
                    continue
                if len(words) != len(inputs):
                    raise ValueError(f"{args.infile}:{number}: expected {len(inputs)} fields")
                cases.append({f: parse_hex(f, w) for f, w in zip(inputs, words)})
        return cases
    fixed = {f: parse_hex(f, getattr(args, f)) for f in inputs if getattr(args, f) is not None}
    key = fixed.get("key", rng.getrandbits(256))
    cases = []
    for _ in range(args.count):
        case = {"key": key}
        for field in inputs[1:]:
            case[field] = fixed[field] if field in fixed else draw(rng, field)
        cases.append(case)
    return cases


def hex_value(field, value):
    return format(value, "0{}x".format((WIDTHS[field] + 3) // 4))


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    for name, (inputs, _, _) in COMMANDS.items():
        cmd = sub.add_parser(name)
        cmd.add_argument("--count", type=int, default=1)
        cmd.add_argument("--seed", type=int, default=1)
        cmd.add_argument("--in", dest="infile")
        cmd.add_argument("--out")
        for field in inputs:
            cmd.add_argument("--" + field, metavar="HEX")
    args = parser.parse_args(argv)

    inputs, outputs, function = COMMANDS[args.command]
    rng = random.Random(args.seed)
    try:
        cases = make_cases(args, inputs, rng)
        for case in cases:
            if args.command in ("subkeys", "powers", "schedule"):
                case.update(function(case, rng))
            else:
                case.update(function(case))
    except (CheckError, ValueError) as error:
        print(f"crypto_ref.py: {error}", file=sys.stderr)
        return 1

    fields = inputs + outputs
    if args.out:
        for field in fields:
            with open(f"{args.out}_{field}.hex", "w", encoding="ascii") as handle:
                for case in cases:
                    handle.write(hex_value(field, case[field]) + "\n")
    else:
        for number, case in enumerate(cases):
            if number:
                print()
            for field in fields:
                print(field, hex_value(field, case[field]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
