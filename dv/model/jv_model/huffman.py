"""Huffman tables: the T.81 Annex K default set, the adaptive builder and canonical codes.

Table numbers follow jv_table_e: 0 luma DC, 1 luma AC, 2 chroma DC, 3 chroma AC, 4 side.
"""

from dataclasses import dataclass, field

MAX_CODE_LENGTH = 16
HIST_SATURATE = (1 << 24) - 1

TABLE_DC_LUMA = 0
TABLE_AC_LUMA = 1
TABLE_DC_CHROMA = 2
TABLE_AC_CHROMA = 3
TABLE_SIDE = 4
NUM_TABLES = 5

EOB = 0x00
ZRL = 0xF0

DC_ALPHABET = tuple(range(12))
AC_ALPHABET = tuple([EOB, ZRL] + [(run << 4) | size for run in range(16) for size in range(1, 11)])
SIDE_ALPHABET = tuple(range(64))
ALPHABETS = (DC_ALPHABET, AC_ALPHABET, DC_ALPHABET, AC_ALPHABET, SIDE_ALPHABET)

# T.81 Annex K, tables K.3 to K.6, as BITS (lengths 1 to 16) and HUFFVAL
ANNEX_K_BITS = {
    TABLE_DC_LUMA: (0, 1, 5, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0),
    TABLE_DC_CHROMA: (0, 3, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0),
    TABLE_AC_LUMA: (0, 2, 1, 3, 3, 2, 4, 3, 5, 5, 4, 4, 0, 0, 1, 0x7D),
    TABLE_AC_CHROMA: (0, 2, 1, 2, 4, 4, 3, 4, 7, 5, 4, 4, 0, 1, 2, 0x77),
}

ANNEX_K_HUFFVAL = {
    TABLE_DC_LUMA: tuple(range(12)),
    TABLE_DC_CHROMA: tuple(range(12)),
    TABLE_AC_LUMA: (
        0x01, 0x02, 0x03, 0x00, 0x04, 0x11, 0x05, 0x12,
        0x21, 0x31, 0x41, 0x06, 0x13, 0x51, 0x61, 0x07,
        0x22, 0x71, 0x14, 0x32, 0x81, 0x91, 0xA1, 0x08,
        0x23, 0x42, 0xB1, 0xC1, 0x15, 0x52, 0xD1, 0xF0,
        0x24, 0x33, 0x62, 0x72, 0x82, 0x09, 0x0A, 0x16,
        0x17, 0x18, 0x19, 0x1A, 0x25, 0x26, 0x27, 0x28,
        0x29, 0x2A, 0x34, 0x35, 0x36, 0x37, 0x38, 0x39,
        0x3A, 0x43, 0x44, 0x45, 0x46, 0x47, 0x48, 0x49,
        0x4A, 0x53, 0x54, 0x55, 0x56, 0x57, 0x58, 0x59,
        0x5A, 0x63, 0x64, 0x65, 0x66, 0x67, 0x68, 0x69,
        0x6A, 0x73, 0x74, 0x75, 0x76, 0x77, 0x78, 0x79,
        0x7A, 0x83, 0x84, 0x85, 0x86, 0x87, 0x88, 0x89,
        0x8A, 0x92, 0x93, 0x94, 0x95, 0x96, 0x97, 0x98,
        0x99, 0x9A, 0xA2, 0xA3, 0xA4, 0xA5, 0xA6, 0xA7,
        0xA8, 0xA9, 0xAA, 0xB2, 0xB3, 0xB4, 0xB5, 0xB6,
        0xB7, 0xB8, 0xB9, 0xBA, 0xC2, 0xC3, 0xC4, 0xC5,
        0xC6, 0xC7, 0xC8, 0xC9, 0xCA, 0xD2, 0xD3, 0xD4,
        0xD5, 0xD6, 0xD7, 0xD8, 0xD9, 0xDA, 0xE1, 0xE2,
        0xE3, 0xE4, 0xE5, 0xE6, 0xE7, 0xE8, 0xE9, 0xEA,
        0xF1, 0xF2, 0xF3, 0xF4, 0xF5, 0xF6, 0xF7, 0xF8,
        0xF9, 0xFA,
    ),
    TABLE_AC_CHROMA: (
        0x00, 0x01, 0x02, 0x03, 0x11, 0x04, 0x05, 0x21,
        0x31, 0x06, 0x12, 0x41, 0x51, 0x07, 0x61, 0x71,
        0x13, 0x22, 0x32, 0x81, 0x08, 0x14, 0x42, 0x91,
        0xA1, 0xB1, 0xC1, 0x09, 0x23, 0x33, 0x52, 0xF0,
        0x15, 0x62, 0x72, 0xD1, 0x0A, 0x16, 0x24, 0x34,
        0xE1, 0x25, 0xF1, 0x17, 0x18, 0x19, 0x1A, 0x26,
        0x27, 0x28, 0x29, 0x2A, 0x35, 0x36, 0x37, 0x38,
        0x39, 0x3A, 0x43, 0x44, 0x45, 0x46, 0x47, 0x48,
        0x49, 0x4A, 0x53, 0x54, 0x55, 0x56, 0x57, 0x58,
        0x59, 0x5A, 0x63, 0x64, 0x65, 0x66, 0x67, 0x68,
        0x69, 0x6A, 0x73, 0x74, 0x75, 0x76, 0x77, 0x78,
        0x79, 0x7A, 0x82, 0x83, 0x84, 0x85, 0x86, 0x87,
        0x88, 0x89, 0x8A, 0x92, 0x93, 0x94, 0x95, 0x96,
        0x97, 0x98, 0x99, 0x9A, 0xA2, 0xA3, 0xA4, 0xA5,
        0xA6, 0xA7, 0xA8, 0xA9, 0xAA, 0xB2, 0xB3, 0xB4,
        0xB5, 0xB6, 0xB7, 0xB8, 0xB9, 0xBA, 0xC2, 0xC3,
        0xC4, 0xC5, 0xC6, 0xC7, 0xC8, 0xC9, 0xCA, 0xD2,
        0xD3, 0xD4, 0xD5, 0xD6, 0xD7, 0xD8, 0xD9, 0xDA,
        0xE2, 0xE3, 0xE4, 0xE5, 0xE6, 0xE7, 0xE8, 0xE9,
        0xEA, 0xF2, 0xF3, 0xF4, 0xF5, 0xF6, 0xF7, 0xF8,
        0xF9, 0xFA,
    ),
}

# side table of the default set: symbol s has the 7-bit code s
SIDE_DEFAULT_BITS = (0,) * 6 + (64,) + (0,) * 9
SIDE_DEFAULT_HUFFVAL = SIDE_ALPHABET


def first_codes(bits):
    """C(k) for k = 1 to 16 by the recurrence C(1) = 0, C(k) = (C(k - 1) + N(k - 1)) << 1."""
    codes = [0] * MAX_CODE_LENGTH
    for k in range(1, MAX_CODE_LENGTH):
        codes[k] = (codes[k - 1] + bits[k - 1]) << 1
    return codes


def base_memory(bits):
    """Base of each length: the running count of symbols with shorter codes minus C(k)."""
    minimum = first_codes(bits)
    bases = []
    running = 0
    for k in range(MAX_CODE_LENGTH):
        bases.append(running - minimum[k])
        running += bits[k]
    return bases


def check_bits(bits, huffval):
    """Raise ValueError unless BITS and HUFFVAL describe a valid T.81 code without the all-ones word."""
    if len(bits) != MAX_CODE_LENGTH:
        raise ValueError("BITS must have 16 counts")
    if sum(bits) != len(huffval):
        raise ValueError(f"BITS total {sum(bits)} differs from {len(huffval)} HUFFVAL entries")
    if len(set(huffval)) != len(huffval):
        raise ValueError("HUFFVAL repeats a symbol")
    minimum = first_codes(bits)
    for k in range(MAX_CODE_LENGTH):
        if bits[k] and minimum[k] + bits[k] > (1 << (k + 1)) - 1:
            raise ValueError(f"codes of length {k + 1} overflow or use the all-ones word")


@dataclass
class HuffTable:
    """One table: BITS, HUFFVAL and the derived code and length of every symbol."""

    bits: tuple
    huffval: tuple
    code: dict = field(default_factory=dict)
    length: dict = field(default_factory=dict)

    @classmethod
    def from_bits(cls, bits, huffval):
        bits = tuple(int(count) for count in bits)
        huffval = tuple(int(symbol) for symbol in huffval)
        check_bits(bits, huffval)
        table = cls(bits, huffval)
        bases = base_memory(bits)
        position = 0
        for k in range(MAX_CODE_LENGTH):
            for _ in range(bits[k]):
                symbol = huffval[position]
                table.code[symbol] = position - bases[k]
                table.length[symbol] = k + 1
                position += 1
        return table

    def lookup(self, symbol):
        """(code, length); length 0 for a symbol outside the table."""
        return self.code.get(symbol, 0), self.length.get(symbol, 0)

    def dht_bytes(self):
        return bytes(self.bits) + bytes(self.huffval)


@dataclass
class TableSet:
    """Five tables; name is 'default', 'half0' or 'half1'."""

    name: str
    tables: tuple

    def __getitem__(self, table_id):
        return self.tables[table_id]


def default_set():
    tables = [None] * NUM_TABLES
    for table_id, bits in ANNEX_K_BITS.items():
        tables[table_id] = HuffTable.from_bits(bits, ANNEX_K_HUFFVAL[table_id])
    tables[TABLE_SIDE] = HuffTable.from_bits(SIDE_DEFAULT_BITS, SIDE_DEFAULT_HUFFVAL)
    return TableSet("default", tuple(tables))


DEFAULT_SET = default_set()


# builder

PSEUDO = -1


def package_merge_lengths(weights, limit=MAX_CODE_LENGTH):
    """Code lengths by package-merge exactly as the specification orders it.

    weights is a list of (weight, symbol) leaves, the pseudo-symbol having
    symbol PSEUDO. Returns {symbol: length} for every leaf.
    """
    leaves = sorted(weights, key=lambda leaf: (leaf[0], leaf[1]))
    count = len(leaves)
    if count < 2:
        raise ValueError("package-merge needs at least two leaves")
    if count > (1 << limit):
        raise ValueError("too many leaves for the length limit")

    # items are (weight, is_package, leaf position or package index)
    lists = {limit: [(weight, False, position) for position, (weight, _) in enumerate(leaves)]}
    package_counts = {}
    for level in range(limit - 1, 0, -1):
        below = lists[level + 1]
        packages = [
            (below[2 * i][0] + below[2 * i + 1][0], True, i) for i in range(len(below) // 2)
        ]
        package_counts[level] = len(packages)
        merged = []
        leaf_index = package_index = 0
        leaf_items = lists[limit]
        while leaf_index < len(leaf_items) or package_index < len(packages):
            take_leaf = package_index >= len(packages) or (
                leaf_index < len(leaf_items) and leaf_items[leaf_index][0] <= packages[package_index][0]
            )
            if take_leaf:
                merged.append(leaf_items[leaf_index])
                leaf_index += 1
            else:
                merged.append(packages[package_index])
                package_index += 1
        lists[level] = merged

    # selection, walking down from list 1
    selected = 2 * count - 2
    leaf_counts = {}
    for level in range(1, limit + 1):
        items = lists[level][:selected]
        if len(items) < selected:
            raise ValueError("package-merge selection ran past a list")
        leaf_counts[level] = sum(1 for item in items if not item[1])
        selected = 2 * sum(1 for item in items if item[1])

    lengths = {}
    for position, (_, symbol) in enumerate(leaves):
        lengths[symbol] = sum(1 for level in range(1, limit + 1) if position < leaf_counts[level])
    return lengths


def build_table(counts, alphabet):
    """Build one table from a histogram {symbol: count} over an alphabet."""
    leaves = [(0, PSEUDO)]
    for symbol in alphabet:
        count = min(int(counts.get(symbol, 0)), HIST_SATURATE)
        leaves.append((count + 1, symbol))
    lengths = package_merge_lengths(leaves)
    bits = [0] * MAX_CODE_LENGTH
    for symbol in alphabet:
        bits[lengths[symbol] - 1] += 1
    huffval = sorted(alphabet, key=lambda symbol: (lengths[symbol], symbol))
    return HuffTable.from_bits(bits, huffval), lengths[PSEUDO]


def build_set(histograms, name):
    """Build all five tables; histograms[t] is {symbol: count} for table t."""
    tables = []
    for table_id, alphabet in enumerate(ALPHABETS):
        table, _ = build_table(histograms[table_id], alphabet)
        tables.append(table)
    return TableSet(name, tuple(tables))


# fallback bound

def block_fallback_bits(dc_table, ac_table):
    """Largest cost of one fallback block: DC code and extra bits, then EOB."""
    dc_worst = max(dc_table.length[c] + c for c in DC_ALPHABET)
    return dc_worst + ac_table.length[EOB]


def fallback_bound(table_set, chroma_blocks):
    """F of a table set for an MCU given as a list of booleans (True for a chroma block)."""
    total = 0
    for is_chroma in chroma_blocks:
        if is_chroma:
            total += block_fallback_bits(table_set[TABLE_DC_CHROMA], table_set[TABLE_AC_CHROMA])
        else:
            total += block_fallback_bits(table_set[TABLE_DC_LUMA], table_set[TABLE_AC_LUMA])
    return total + 8 * ((total + 7) // 8)
