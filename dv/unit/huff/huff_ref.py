"""Reference of the table build in the specification, section "Huffman tables"."""

MAX_LEN = 16
COUNT_MAX = (1 << 24) - 1

DC_ALPHABET = list(range(12))
AC_ALPHABET = [0x00] + [(run << 4) | size for run in range(16) for size in range(1, 11)] + [0xF0]
AC_ALPHABET.sort()
SIDE_ALPHABET = list(range(64))

# table order of jv_table_e
ALPHABETS = [DC_ALPHABET, AC_ALPHABET, DC_ALPHABET, AC_ALPHABET, SIDE_ALPHABET]

PSEUDO = None


def sorted_leaves(counts, alphabet):
    """Leaves as (weight, symbol), pseudo-symbol first, ascending weight then symbol."""
    leaves = [(0, PSEUDO)] + [(counts.get(symbol, 0) + 1, symbol) for symbol in alphabet]
    return sorted(leaves, key=lambda leaf: (leaf[0], -1 if leaf[1] is None else leaf[1]))


def package_merge(weights):
    """Return (lists, c) for leaf weights in sorted order; lists[l] holds (weight, is_leaf)."""
    n = len(weights)
    lists = {MAX_LEN: [(w, True) for w in weights]}
    for level in range(MAX_LEN - 1, 0, -1):
        below = lists[level + 1]
        packages = [below[2 * i][0] + below[2 * i + 1][0] for i in range(len(below) // 2)]
        merged = []
        i = j = 0
        while i < n or j < len(packages):
            if j == len(packages) or (i < n and weights[i] <= packages[j]):
                merged.append((weights[i], True))
                i += 1
            else:
                merged.append((packages[j], False))
                j += 1
        lists[level] = merged
    c = {}
    selected = 2 * n - 2
    for level in range(1, MAX_LEN + 1):
        items = lists[level][:selected]
        assert len(items) == selected
        c[level] = sum(1 for item in items if item[1])
        selected = 2 * (selected - c[level])
    return lists, c


def leaf_lengths(n, c):
    return [sum(1 for level in range(1, MAX_LEN + 1) if i < c[level]) for i in range(n)]


def canonical(bits):
    """First codes C(k), running counts and bases for BITS(1..16) given as a list of 16."""
    first = [0] * (MAX_LEN + 2)
    start = [0] * (MAX_LEN + 2)
    base = [0] * (MAX_LEN + 2)
    for k in range(2, MAX_LEN + 1):
        first[k] = (first[k - 1] + bits[k - 2]) << 1
        start[k] = start[k - 1] + bits[k - 2]
    for k in range(1, MAX_LEN + 1):
        base[k] = start[k] - first[k]
    return first[1:MAX_LEN + 1], start[1:MAX_LEN + 1], base[1:MAX_LEN + 1]


class Table:
    """Result of one table build."""

    def __init__(self, lengths, codes, bits, huffval, pseudo_len, lists, c):
        self.lengths = lengths
        self.codes = codes
        self.bits = bits
        self.huffval = huffval
        self.pseudo_len = pseudo_len
        self.lists = lists
        self.c = c


def build_table(counts, alphabet):
    """counts maps symbol to its saturated count; returns a Table."""
    leaves = sorted_leaves(counts, alphabet)
    n = len(leaves)
    lists, c = package_merge([leaf[0] for leaf in leaves])
    leaf_len = leaf_lengths(n, c)
    lengths = {}
    pseudo_len = None
    for (weight, symbol), length in zip(leaves, leaf_len):
        if symbol is PSEUDO:
            pseudo_len = length
        else:
            lengths[symbol] = length
    bits = [sum(1 for length in lengths.values() if length == k) for k in range(1, MAX_LEN + 1)]
    huffval = sorted(lengths, key=lambda symbol: (lengths[symbol], symbol))
    first, start, base = canonical(bits)
    codes = {}
    for position, symbol in enumerate(huffval):
        k = lengths[symbol]
        codes[symbol] = (position - base[k - 1]) & 0xFFFF
    return Table(lengths, codes, bits, huffval, pseudo_len, lists, c)


def build_set(histograms):
    """histograms is a list of five dicts; returns five Tables."""
    return [build_table(histograms[t], ALPHABETS[t]) for t in range(len(ALPHABETS))]
