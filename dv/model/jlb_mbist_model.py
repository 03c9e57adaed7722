# ============================================================================
# jlb_mbist_model.py
# Reference model of the memory BIST and repair chain
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

# ============================================================================
# Constants
# ============================================================================

NUM_MEMORIES = 8
NUM_BACKGROUNDS = 4
MAX_ELEMENTS = 8
MAX_ELEM_OPS = 6
SETUP_WORDS = 16
FAIL_FIFO_DEPTH = 8
FAIL_READS_MAX = (1 << 24) - 1
REPAIR_LEN_MAX = 512
REPAIR_ENTRY_BYTES = 128
REPAIR_IMAGE_OFFSET = 64
CRC32_POLY = 0xEDB88320
CRC32_INIT = 0xFFFFFFFF

BG_SOLID = 0
BG_CHECKER = 1
BG_ROW_STRIPE = 2
BG_COL_STRIPE = 3

KIND_LOGIC = 0
KIND_MEMORY = 1
KIND_REPAIR = 2

# Testbench collar repair register, field offsets from its stage 0
REPAIR_FIELDS = (("row0_en", 1), ("row0", 16), ("row1_en", 1), ("row1", 16),
                 ("col_en", 1), ("col", 6))
COLLAR_REPAIR_BITS = sum(width for _, width in REPAIR_FIELDS)

ODD_BITS = 0xAAAA_AAAA_AAAA_AAAA
EVEN_BITS = 0x5555_5555_5555_5555
WORD_MASK = (1 << 64) - 1


# ============================================================================
# Setup block
# ============================================================================

@dataclass
class MemConfig:
    words: int
    width: int
    col_bits: int = 0
    latency: int = 1

    def __post_init__(self):
        assert 1 <= self.words <= 65536
        assert 1 <= self.width <= 64
        assert 0 <= self.col_bits <= 3
        assert 1 <= self.latency <= 4

    @property
    def data_mask(self):
        return (1 << self.width) - 1

    def word(self):
        return ((self.words - 1) | (self.width - 1) << 16 | self.col_bits << 24
                | (self.latency - 1) << 28)

    @staticmethod
    def from_word(word):
        return MemConfig(words=(word & 0xFFFF) + 1, width=((word >> 16) & 0x3F) + 1,
                         col_bits=(word >> 24) & 0x3, latency=((word >> 28) & 0x3) + 1)


@dataclass
class Element:
    ops: list            # [(write, invert)]
    down: bool = False

    def __post_init__(self):
        assert 1 <= len(self.ops) <= MAX_ELEM_OPS

    def word(self):
        value = 0
        for k, (write, invert) in enumerate(self.ops):
            value |= (int(write) << 1 | int(invert)) << (2 * k)
        return value | (len(self.ops) - 1) << 12 | int(self.down) << 15

    @staticmethod
    def from_word(word):
        count = ((word >> 12) & 0x7) + 1
        assert count <= MAX_ELEM_OPS, "op_count_m1 of 6 or 7 is invalid"
        ops = [(bool((word >> (2 * k + 1)) & 1), bool((word >> (2 * k)) & 1))
               for k in range(count)]
        return Element(ops, bool((word >> 15) & 1))


def parse_ops(text):
    ops = []
    for token in text.split(","):
        token = token.strip()
        assert token[0] in "rw" and token[1] in "01"
        ops.append((token[0] == "w", token[1] == "1"))
    return ops


def algorithm(spec):
    """Elements from a list of (order, "r0,w1") pairs, order 'u', 'd' or 'x'."""
    return [Element(parse_ops(ops), order == "d") for order, ops in spec]


# Any-order elements are run up
MATS_PLUS = algorithm([("x", "w0"), ("u", "r0,w1"), ("d", "r1,w0")])
MARCH_C_MINUS = algorithm([("x", "w0"), ("u", "r0,w1"), ("u", "r1,w0"),
                           ("d", "r0,w1"), ("d", "r1,w0"), ("x", "r0")])
MARCH_SS = algorithm([("x", "w0"), ("u", "r0,r0,w0,r0,w1"), ("u", "r1,r1,w1,r1,w0"),
                      ("d", "r0,r0,w0,r0,w1"), ("d", "r1,r1,w1,r1,w0"), ("x", "r0")])
MARCH_LR = algorithm([("x", "w0"), ("d", "r0,w1"), ("u", "r1,w0,r0,w1"), ("u", "r1,w0"),
                      ("u", "r0,w1,r1,w0"), ("x", "r0")])

ALGORITHMS = {"mats_plus": MATS_PLUS, "march_c_minus": MARCH_C_MINUS,
              "march_ss": MARCH_SS, "march_lr": MARCH_LR}


def ops_per_word(elements):
    return sum(len(e.ops) for e in elements)


def setup_block(configs, elements):
    """Sixteen 32-bit words of EP_MEM_SETUP0 to 15."""
    assert 1 <= len(elements) <= MAX_ELEMENTS
    words = [0] * SETUP_WORDS
    for m in range(NUM_MEMORIES):
        if m < len(configs) and configs[m] is not None:
            words[m] = configs[m].word()
    for e, element in enumerate(elements):
        words[8 + e // 2] |= element.word() << (16 * (e % 2))
    words[12] = len(elements) - 1
    return words


def parse_setup(words):
    configs = [MemConfig.from_word(words[m]) for m in range(NUM_MEMORIES)]
    count = (words[12] & 0x7) + 1
    elements = [Element.from_word((words[8 + e // 2] >> (16 * (e % 2))) & 0xFFFF)
                for e in range(count)]
    return configs, elements


def setup_bytes(words):
    """The 64-byte setup block in memory, word 0 first, little-endian."""
    return b"".join(int(w).to_bytes(4, "little") for w in words)


# ============================================================================
# Backgrounds
# ============================================================================

def background(bg, address, cfg):
    row = address >> cfg.col_bits
    column = address & ((1 << cfg.col_bits) - 1)
    if bg == BG_SOLID:
        word = 0
    elif bg == BG_CHECKER:
        word = ODD_BITS if (row + column) % 2 == 0 else EVEN_BITS
    elif bg == BG_ROW_STRIPE:
        word = WORD_MASK if row % 2 else 0
    else:
        word = ODD_BITS if column % 2 == 0 else EVEN_BITS
    return word & cfg.data_mask


def backgrounds(bg, cfg):
    """B(a) for every address of the memory, as uint64."""
    address = np.arange(cfg.words, dtype=np.uint64)
    row = address >> np.uint64(cfg.col_bits)
    column = address & np.uint64((1 << cfg.col_bits) - 1)
    odd, even, ones = np.uint64(ODD_BITS), np.uint64(EVEN_BITS), np.uint64(WORD_MASK)
    if bg == BG_SOLID:
        words = np.zeros(cfg.words, dtype=np.uint64)
    elif bg == BG_CHECKER:
        words = np.where((row + column) % np.uint64(2) == 0, odd, even)
    elif bg == BG_ROW_STRIPE:
        words = np.where(row % np.uint64(2) == 1, ones, np.uint64(0))
    else:
        words = np.where(column % np.uint64(2) == 0, odd, even)
    return words & np.uint64(cfg.data_mask)


def op_data(bg_word, invert, cfg):
    return (bg_word ^ cfg.data_mask) if invert else bg_word


# ============================================================================
# Faults and repair
# ============================================================================

@dataclass
class StuckAt:
    address: int
    bit: int
    value: int


@dataclass
class Transition:
    address: int
    bit: int
    rising: bool         # True: the cell cannot rise from 0 to 1


@dataclass
class Coupling:
    aggressor: int
    aggressor_bit: int
    rising: bool         # aggressor transition that sensitizes
    victim: int
    victim_bit: int
    inversion: bool      # True: inverts the victim, False: forces value
    value: int = 0


@dataclass
class Alias:
    address: int         # accesses to this address reach the word of target
    target: int


FAULT_CLASSES = (StuckAt, Transition, Coupling, Alias)


@dataclass
class RepairRegister:
    row0_en: int = 0
    row0: int = 0
    row1_en: int = 0
    row1: int = 0
    col_en: int = 0
    col: int = 0

    def bits(self):
        out = []
        for name, width in REPAIR_FIELDS:
            value = getattr(self, name)
            out += [(value >> k) & 1 for k in range(width)]
        return out

    @staticmethod
    def from_bits(bits):
        register = RepairRegister()
        offset = 0
        for name, width in REPAIR_FIELDS:
            setattr(register, name, sum(bits[offset + k] << k for k in range(width)))
            offset += width
        return register

    def rows(self):
        return [row for en, row in ((self.row0_en, self.row0), (self.row1_en, self.row1)) if en]


def fault_addresses(fault):
    if isinstance(fault, (StuckAt, Transition)):
        return {fault.address}
    if isinstance(fault, Coupling):
        return {fault.aggressor, fault.victim}
    return {fault.address, fault.target}


class Memory:
    """Behavioral SRAM behind the testbench collar, with faults and repair.

    Storage starts at zero. Spare rows and the spare column hold no faults.
    Only the words named by a fault are kept, the rest behave ideally.
    """

    def __init__(self, cfg, faults=(), repair=None):
        self.cfg = cfg
        self.faults = list(faults)
        self.repair = repair or RepairRegister()
        self.array = {}
        self.spare_rows = {}
        self.spare_col = {}
        self.plain_state = np.zeros(cfg.words, dtype=np.uint64)
        for f in self.faults:
            for a in fault_addresses(f):
                assert 0 <= a < cfg.words
            if isinstance(f, (StuckAt, Transition)):
                assert f.bit < cfg.width
            if isinstance(f, Coupling):
                assert f.aggressor != f.victim, "coupling within one word is not modelled"
                assert f.aggressor_bit < cfg.width and f.victim_bit < cfg.width
            if isinstance(f, Alias):
                assert f.address != f.target
        self.interesting = set()
        for f in self.faults:
            self.interesting |= fault_addresses(f)

    # Address path
    def _spare_row(self, address):
        row = address >> self.cfg.col_bits
        for index, (en, r) in enumerate(((self.repair.row0_en, self.repair.row0),
                                         (self.repair.row1_en, self.repair.row1))):
            if en and r == row:
                return index
        return None

    def _decode(self, address):
        for f in self.faults:
            if isinstance(f, Alias) and f.address == address:
                return f.target
        return address

    def _stuck(self, physical, word):
        for f in self.faults:
            if isinstance(f, StuckAt) and f.address == physical:
                word = (word & ~(1 << f.bit)) | (f.value << f.bit)
        return word

    def write(self, address, data):
        data &= self.cfg.data_mask
        if self.repair.col_en:
            self.spare_col[address] = (data >> self.repair.col) & 1
        spare = self._spare_row(address)
        if spare is not None:
            self.spare_rows[(spare, address & ((1 << self.cfg.col_bits) - 1))] = data
            return
        physical = self._decode(address)
        old = self.array.get(physical, 0)
        new = data
        for f in self.faults:
            if isinstance(f, Transition) and f.address == physical:
                was, want = (old >> f.bit) & 1, (new >> f.bit) & 1
                if f.rising and was == 0 and want == 1:
                    new &= ~(1 << f.bit)
                if not f.rising and was == 1 and want == 0:
                    new |= 1 << f.bit
        new = self._stuck(physical, new)
        self.array[physical] = new

        # Victims in other words, after the aggressor word is written
        for f in self.faults:
            if isinstance(f, Coupling) and f.aggressor == physical:
                was, now = (old >> f.aggressor_bit) & 1, (new >> f.aggressor_bit) & 1
                if was != now and now == int(f.rising):
                    victim = self.array.get(f.victim, 0)
                    if f.inversion:
                        victim ^= 1 << f.victim_bit
                    else:
                        victim = (victim & ~(1 << f.victim_bit)) | (f.value << f.victim_bit)
                    self.array[f.victim] = self._stuck(f.victim, victim)

    def read(self, address):
        spare = self._spare_row(address)
        if spare is not None:
            word = self.spare_rows.get((spare, address & ((1 << self.cfg.col_bits) - 1)), 0)
        else:
            physical = self._decode(address)
            word = self._stuck(physical, self.array.get(physical, 0))
        if self.repair.col_en:
            bit = self.spare_col.get(address, 0)
            word = (word & ~(1 << self.repair.col)) | (bit << self.repair.col)
        return word & self.cfg.data_mask


# ============================================================================
# March engine
# ============================================================================

@dataclass
class FailRecord:
    memory: int
    background: int
    element: int
    operation: int
    address: int
    fail_bits: int

    def head1(self):
        return (self.operation << 12 | self.element << 8 | self.background << 4
                | self.memory)

    def log_words(self, domain, overflow=0):
        """FAIL_LOG0 to FAIL_LOG3 of this entry, LEVEL left zero."""
        return [1 << 31 | overflow << 30 | 1 << 29 | domain << 24 | self.address,
                self.head1(), self.fail_bits & 0xFFFF_FFFF, self.fail_bits >> 32]


@dataclass
class SessionResult:
    flags: int = 0
    fail_reads: int = 0          # saturating, as the endpoint shows it
    total_fail_reads: int = 0
    records: list = field(default_factory=list)   # first failing reads
    fifo: list = field(default_factory=list)      # FIFO content, no remove
    overflow: bool = False
    cycles: int = 0

    @property
    def verdict(self):
        return "FAIL" if self.flags else "PASS"

    def mem_result(self):
        """EP_MEM_RESULT."""
        return (self.fail_reads & 0xFF_FFFF) << 8 | self.flags


# The register log can take more than the FIFO holds when the scheduler
# drains the FIFO during the session
KEEP_RECORDS = 256


def engine_cycles(configs, elements, mem_enable, bg_enable):
    """Cycles with dom_mem_test_en high."""
    b = bin(bg_enable & 0xF).count("1")
    k = ops_per_word(elements)
    return sum(b * k * configs[m].words + configs[m].latency + 3
               for m in range(NUM_MEMORIES) if mem_enable >> m & 1)


def operation_sequence(cfg, elements, bg_enable, memory=0):
    """Every operation in issue order: (bg, element, op, address, write, data)."""
    for bg in range(NUM_BACKGROUNDS):
        if not bg_enable >> bg & 1:
            continue
        for e, element in enumerate(elements):
            order = range(cfg.words - 1, -1, -1) if element.down else range(cfg.words)
            for a in order:
                base = background(bg, a, cfg)
                for k, (write, invert) in enumerate(element.ops):
                    yield bg, e, k, a, write, op_data(base, invert, cfg)


def run_session(configs, elements, mem_enable, bg_enable, memories,
                rdata_stuck=(), result=None):
    """One MEMORY session. memories maps an index to its Memory, whose state
    carries over to the next session. rdata_stuck lists (bit, value) of the
    domain's read data bus."""
    result = result or SessionResult()
    result.cycles = engine_cycles(configs, elements, mem_enable, bg_enable)
    stuck_and = WORD_MASK
    stuck_or = 0
    for bit, value in rdata_stuck:
        stuck_and &= ~(1 << bit)
        stuck_or |= value << bit
    for m in range(NUM_MEMORIES):
        if mem_enable >> m & 1:
            _run_memory(m, configs[m], elements, bg_enable, memories[m],
                        stuck_and, stuck_or, result)
    result.fail_reads = min(result.total_fail_reads, FAIL_READS_MAX)
    result.fifo = result.records[:FAIL_FIFO_DEPTH]
    result.overflow = result.total_fail_reads > FAIL_FIFO_DEPTH
    return result


def _run_memory(m, cfg, elements, bg_enable, memory, stuck_and, stuck_or, result):
    n = cfg.words
    mask = np.uint64(cfg.data_mask)
    special = sorted(memory.interesting)
    plain = np.ones(n, dtype=bool)
    plain[special] = False

    # Plain words are ideal, so one vector holds them all
    state = memory.plain_state
    s_and, s_or = np.uint64(stuck_and), np.uint64(stuck_or)

    for bg in range(NUM_BACKGROUNDS):
        if not bg_enable >> bg & 1:
            continue
        base = backgrounds(bg, cfg)
        for e, element in enumerate(elements):
            count = len(element.ops)
            fails = []

            # Plain words, vectorized over addresses
            for k, (write, invert) in enumerate(element.ops):
                data = (base ^ mask) if invert else base
                if write:
                    state = np.where(plain, data, state)
                    continue
                bits = (((state & s_and) | s_or) ^ data) & mask
                failing = (bits != 0) & plain
                number = int(np.count_nonzero(failing))
                if number == 0:
                    continue
                result.total_fail_reads += number
                result.flags |= 1 << m
                addresses = np.nonzero(failing)[0]
                if element.down:
                    addresses = addresses[::-1]
                for a in addresses[:KEEP_RECORDS]:
                    a = int(a)
                    position = (n - 1 - a) if element.down else a
                    fails.append((position * count + k,
                                  FailRecord(m, bg, e, k, a, int(bits[a]))))

            # Words with faults, one operation at a time in issue order
            order = sorted(special, key=lambda a: (n - 1 - a) if element.down else a)
            for a in order:
                position = (n - 1 - a) if element.down else a
                word = int(base[a])
                for k, (write, invert) in enumerate(element.ops):
                    data = word ^ cfg.data_mask if invert else word
                    if write:
                        memory.write(a, data)
                        continue
                    seen = (memory.read(a) & stuck_and) | stuck_or
                    bits = (seen ^ data) & cfg.data_mask
                    if bits:
                        result.total_fail_reads += 1
                        result.flags |= 1 << m
                        fails.append((position * count + k, FailRecord(m, bg, e, k, a, bits)))

            fails.sort(key=lambda item: item[0])
            room = KEEP_RECORDS - len(result.records)
            result.records += [record for _, record in fails[:max(room, 0)]]
    memory.plain_state = state


# ============================================================================
# Repair chain
# ============================================================================

class Chain:
    """Serial repair chain. Stage 0 drives dom_rep_so. A broken stage takes 0
    instead of the stage above it, a stuck stage always holds its value."""

    def __init__(self, length, broken=None, stuck=None):
        self.length = length
        self.broken = broken
        self.stuck = stuck
        self.stages = [0] * length
        self.update = [0] * length
        self._hold()

    def _hold(self):
        if self.stuck is not None:
            self.stages[self.stuck[0]] = self.stuck[1]

    def so(self):
        return self.stages[0] if self.length else 0

    def shift(self, si):
        upper = self.stages[1:] + [si]
        self.stages = [0 if i == self.broken else upper[i] for i in range(self.length)]
        self._hold()

    def apply_update(self):
        self.update = list(self.stages)

    def power_down(self):
        self.stages = [0] * self.length
        self.update = [0] * self.length
        self._hold()


@dataclass
class RepairRun:
    mismatch: bool
    first_mismatch: int
    updated: bool

    @property
    def verdict(self):
        return "FAIL" if self.mismatch else "PASS"

    def repair_result(self):
        """EP_REPAIR_RESULT."""
        first = self.first_mismatch if self.mismatch else 0
        return (first & 0x1FF) << 16 | int(self.mismatch) << 1 | int(self.updated)


def load_chain(chain, image):
    """Two passes of n shift cycles, readback compare, update on a match.
    Image bit k enters in shift cycle k of each pass."""
    n = len(image)
    assert 1 <= n <= REPAIR_LEN_MAX
    for k in range(n):
        chain.shift(image[k])
    first = None
    for k in range(n):
        if chain.so() != image[k] and first is None:
            first = k
        chain.shift(image[k])
    if first is None:
        chain.apply_update()
    return RepairRun(first is not None, first or 0, first is None)


def chain_image(registers, extra=0):
    """Image bits of a domain's collars, memory 0 next to dom_rep_so."""
    bits = []
    for register in registers:
        bits += register.bits()
    return bits + [0] * extra


def registers_of(bits, count):
    return [RepairRegister.from_bits(bits[COLLAR_REPAIR_BITS * m:COLLAR_REPAIR_BITS * (m + 1)])
            for m in range(count)]


def image_words(bits):
    """EP_REPAIR_IMAGE0 to 15."""
    words = [0] * (REPAIR_LEN_MAX // 32)
    for i, bit in enumerate(bits):
        words[i // 32] |= bit << (i % 32)
    return words


# ============================================================================
# Repair table entry
# ============================================================================

def crc32(data, crc=CRC32_INIT):
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (CRC32_POLY if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def repair_entry(bits, length=None, reserved_fill=0, crc_flip=0):
    """128-byte table entry. crc_flip is XORed into the stored CRC."""
    length = len(bits) if length is None else length
    entry = bytearray(REPAIR_ENTRY_BYTES)
    entry[0:4] = (length & 0xFFFF_FFFF).to_bytes(4, "little")
    for k in range(8, REPAIR_IMAGE_OFFSET):
        entry[k] = (reserved_fill + k) & 0xFF if reserved_fill else 0
    for i, bit in enumerate(bits):
        entry[REPAIR_IMAGE_OFFSET + i // 8] |= bit << (i % 8)
    crc = crc32(bytes(entry[0:4]) + bytes(entry[REPAIR_IMAGE_OFFSET:]))
    entry[4:8] = (crc ^ crc_flip).to_bytes(4, "little")
    return bytes(entry)


def check_entry(entry):
    """Length of a valid entry, or None where the session ends with ERROR."""
    length = int.from_bytes(entry[0:4], "little") & 0x3FF
    crc = int.from_bytes(entry[4:8], "little")
    if crc != crc32(bytes(entry[0:4]) + bytes(entry[REPAIR_IMAGE_OFFSET:REPAIR_ENTRY_BYTES])):
        return None
    if length == 0 or length > REPAIR_LEN_MAX:
        return None
    return length


def entry_bits(entry, length):
    return [(entry[REPAIR_IMAGE_OFFSET + i // 8] >> (i % 8)) & 1 for i in range(length)]


# ============================================================================
# Repair analysis
# ============================================================================

def repair_for(cfg, faults):
    """Spare allocation that covers every fault, or None. Faults on one data
    bit in several rows take the spare column, the rest take rows. An alias
    needs the row of its address."""
    cells = []
    for f in faults:
        if isinstance(f, (StuckAt, Transition)):
            cells.append((f.address, f.bit))
        elif isinstance(f, Coupling):
            cells.append((f.victim, f.victim_bit))
        else:
            cells.append((f.address, None))

    def with_rows(register, rows):
        if len(rows) > 2:
            return None
        for index, row in enumerate(rows):
            setattr(register, f"row{index}_en", 1)
            setattr(register, f"row{index}", row)
        return register

    rows = sorted({a >> cfg.col_bits for a, _ in cells})
    if len(rows) <= 2:
        return with_rows(RepairRegister(), rows)
    for bit in sorted({b for _, b in cells if b is not None}):
        rest = sorted({a >> cfg.col_bits for a, b in cells if b != bit})
        if len(rest) <= 2:
            return with_rows(RepairRegister(col_en=1, col=bit), rest)
    return None
