#!/usr/bin/env python3
# ============================================================================
# test_present.py
# Self-checks of the PRESENT-80 reference
# ============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_present as present  # noqa: E402

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)


def weight(value):
    return bin(value).count("1")


# ============================================================================
# S-box criteria
# ============================================================================

# "PRESENT: An Ultra-Lightweight Block Cipher", Section 4.3, conditions 1 to 4,
# and the bounds of Section 5 (differential probability 2^-2, linear bias 1/4)

def difference_table(sbox):
    table = [[0] * 16 for _ in range(16)]
    for x in range(16):
        for delta_in in range(16):
            table[delta_in][sbox[x] ^ sbox[x ^ delta_in]] += 1
    return table


def walsh(sbox, a, b):
    return sum((-1) ** ((weight(b & sbox[x]) + weight(a & x)) & 1) for x in range(16))


def test_sbox():
    sbox = present.SBOX
    check(sorted(sbox) == list(range(16)), "S-box is not a bijection")

    table = difference_table(sbox)
    nonzero = [(i, o) for i in range(1, 16) for o in range(1, 16)]
    worst = max(table[i][o] for i, o in nonzero)
    check(worst <= 4, f"condition 1: difference count {worst} above 4")
    check(worst == 4, f"differential probability {worst}/16, the paper gives 2^-2")
    for i, o in nonzero:
        if weight(i) == 1 and weight(o) == 1:
            check(table[i][o] == 0,
                  f"condition 2: input difference {i:x} gives output difference {o:x}")

    coefficients = {(a, b): walsh(sbox, a, b) for a in range(16) for b in range(16)}
    worst = max(abs(coefficients[a, b]) for a in range(1, 16) for b in range(1, 16))
    check(worst <= 8, f"condition 3: Fourier coefficient {worst} above 8")
    check(worst == 8, f"largest linear bias {worst}/32, the paper gives 1/4")
    for a in (1, 2, 4, 8):
        for b in (1, 2, 4, 8):
            check(abs(coefficients[a, b]) <= 4,
                  f"condition 4: coefficient of masks {a:x}, {b:x} is {coefficients[a, b]}")


# ============================================================================
# Permutation
# ============================================================================

def test_permutation():
    table = present.PERMUTATION
    check(sorted(table) == list(range(64)), "P is not a permutation of 64 bits")
    for i in range(63):
        check(table[i] == (16 * i) % 63, f"P({i}) = {table[i]}, not 16*{i} mod 63")
    check(table[63] == 63, "bit 63 moves")

    # single bits through p_layer land where P says
    for i in range(64):
        check(present.p_layer(1 << i) == 1 << table[i], f"p_layer moves bit {i} wrongly")


# ============================================================================
# Key schedule
# ============================================================================

# Bit-list transcription of the three update steps, Section 3, with k[79]
# first in the list
def key_update_bits(key, counter):
    bits = [(key >> (79 - n)) & 1 for n in range(80)]

    # [k79 ... k0] = [k18 ... k0 k79 ... k19]
    order = list(range(18, -1, -1)) + list(range(79, 18, -1))
    bits = [bits[79 - k] for k in order]

    # [k79 k78 k77 k76] = S[k79 k78 k77 k76]
    top = present.SBOX[bits[0] << 3 | bits[1] << 2 | bits[2] << 1 | bits[3]]
    bits[0:4] = [(top >> 3) & 1, (top >> 2) & 1, (top >> 1) & 1, top & 1]

    # [k19 ... k15] ^= round_counter, its low bit on k15
    for n in range(5):
        bits[79 - (15 + n)] ^= (counter >> n) & 1
    return sum(bit << (79 - n) for n, bit in enumerate(bits))


def test_key_schedule():
    rng = random.Random(3)
    for _ in range(200):
        key = rng.getrandbits(80)
        counter = rng.randrange(1, 32)
        check(present.key_update(key, counter) == key_update_bits(key, counter),
              f"key update of {key:020x} in round {counter}")

    keys = present.round_keys(0)
    check(len(keys) == 32, f"{len(keys)} round keys, 32 expected")
    check(keys[0] == 0, "K1 of the zero key is not zero")
    check(keys[1] == 0xC000_0000_0000_0000,
          f"K2 of the zero key is {keys[1]:016x}, the S-box of zero is C")


# ============================================================================
# Published test vectors
# ============================================================================

ONES_KEY = (1 << 80) - 1
ONES_TEXT = (1 << 64) - 1

VECTORS = (
    (0, 0, 0x5579_C138_7B22_8445),
    (ONES_KEY, 0, 0xE72C_46C0_F594_5049),
    (0, ONES_TEXT, 0xA112_FFC7_2F68_417B),
    (ONES_KEY, ONES_TEXT, 0x3333_DCD3_2132_10D2),
)


def test_vectors():
    for key, plaintext, ciphertext in VECTORS:
        result = present.encrypt(key, plaintext)
        check(result == ciphertext,
              f"key {key:020x} plaintext {plaintext:016x}: {result:016x}, "
              f"published {ciphertext:016x}")


# ============================================================================
# Main
# ============================================================================

def main():
    for test in (test_sbox, test_permutation, test_key_schedule, test_vectors):
        before = len(failures)
        test()
        print(f"{test.__name__}: {'ok' if len(failures) == before else 'FAILED'}")
    for message in failures:
        print(f"FAILED: {message}")
    print(f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
