# ============================================================================
# jlb_present.py
# PRESENT-80 encryption for the unlock reference
# ============================================================================

# Written from "PRESENT: An Ultra-Lightweight Block Cipher", Section 3 (round
# structure, S-box layer, permutation layer and 80-bit key schedule).

BLOCK_W = 64
KEY_W = 80
ROUNDS = 31

BLOCK_MASK = (1 << BLOCK_W) - 1
KEY_MASK = (1 << KEY_W) - 1

SBOX = (0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2)


# ============================================================================
# Layers
# ============================================================================

def permutation(i):
    """Position that state bit i moves to."""
    return 63 if i == 63 else (16 * i) % 63


PERMUTATION = tuple(permutation(i) for i in range(BLOCK_W))


def sbox_layer(state):
    out = 0
    for n in range(BLOCK_W // 4):
        out |= SBOX[(state >> (4 * n)) & 0xF] << (4 * n)
    return out


def p_layer(state):
    out = 0
    for i in range(BLOCK_W):
        out |= ((state >> i) & 1) << PERMUTATION[i]
    return out


def round_key(key):
    return key >> (KEY_W - BLOCK_W)


def key_update(key, round_counter):
    """Key register after round round_counter (1 to 31)."""
    key = ((key << 61) | (key >> (KEY_W - 61))) & KEY_MASK
    key = (SBOX[key >> 76] << 76) | (key & ((1 << 76) - 1))
    return key ^ ((round_counter & 0x1F) << 15)


def round_keys(key):
    """The 32 round keys K1 to K32 of an 80-bit key."""
    keys = []
    key &= KEY_MASK
    for counter in range(1, ROUNDS + 1):
        keys.append(round_key(key))
        key = key_update(key, counter)
    keys.append(round_key(key))
    return keys


# ============================================================================
# Encryption
# ============================================================================

def encrypt(key, plaintext):
    keys = round_keys(key)
    state = plaintext & BLOCK_MASK
    for k in keys[:ROUNDS]:
        state = p_layer(sbox_layer(state ^ k))
    return state ^ keys[ROUNDS]
