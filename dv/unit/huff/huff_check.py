"""Checks of a built code set that share nothing with the reference build."""

import heapq

LIMIT = 16


def optimal_cost(weights, limit=LIMIT):
    """Least sum of w * len over prefix codes with every len <= limit, by dynamic programming.

    The weights are taken heaviest first; cost[level][slots] is the least cost of the symbols
    not yet placed when the tree has that many free nodes at that level.
    """
    order = sorted(weights, reverse=True)
    n = len(order)
    inf = float("inf")
    # after[i][level][slots] for symbols i.. remaining, kept one i at a time
    nxt = [[0] * (n + 2) for _ in range(limit + 2)]
    for i in range(n - 1, -1, -1):
        cur = [[inf] * (n + 2) for _ in range(limit + 2)]
        remaining = n - i
        for level in range(limit, 0, -1):
            for slots in range(1, remaining + 1):
                best = order[i] * level + nxt[level][min(slots - 1, remaining - 1)]
                if level < limit:
                    deeper = cur[level + 1][min(2 * slots, remaining)]
                    best = min(best, deeper)
                cur[level][slots] = best
        nxt = cur
    return nxt[1][min(2, n)]


def huffman_cost(weights):
    """Unlimited Huffman cost and its deepest level."""
    heap = [(w, 0, index) for index, w in enumerate(weights)]
    heapq.heapify(heap)
    total = 0
    tag = len(weights)
    while len(heap) > 1:
        w1, d1, _ = heapq.heappop(heap)
        w2, d2, _ = heapq.heappop(heap)
        total += w1 + w2
        heapq.heappush(heap, (w1 + w2, max(d1, d2) + 1, tag))
        tag += 1
    return total, heap[0][1]


def check_code_set(lengths, codes, weights):
    """Return a list of faults of a code set; lengths, codes, weights map symbol to value.

    The set must be prefix-free, use no all-ones codeword, and leave exactly the all-ones
    codeword of its longest length free, which is the slot of the zero-weight pseudo-symbol.
    """
    faults = []
    words = []
    for symbol, length in lengths.items():
        code = codes[symbol]
        if not 1 <= length <= LIMIT:
            faults.append(f"symbol {symbol:#x} has length {length}")
            continue
        if code >> length:
            faults.append(f"symbol {symbol:#x} code {code:#x} wider than {length}")
        if code == (1 << length) - 1:
            faults.append(f"symbol {symbol:#x} has the all-ones code of length {length}")
        words.append(format(code, f"0{length}b"))
    words.sort()
    for shorter, longer in zip(words, words[1:]):
        if longer.startswith(shorter):
            faults.append(f"code {shorter} is a prefix of {longer}")
    longest = max(lengths.values())
    if "1" * longest in words:
        faults.append("the all-ones codeword of the longest length is used")
    kraft = sum(1 << (LIMIT - length) for length in lengths.values())
    kraft += 1 << (LIMIT - longest)
    if kraft != 1 << LIMIT:
        faults.append(f"Kraft sum with the free codeword is {kraft} / {1 << LIMIT}")
    cost = sum(weights[symbol] * lengths[symbol] for symbol in lengths)
    leaf_weights = [0] + [weights[symbol] for symbol in lengths]
    best = optimal_cost(leaf_weights)
    if cost != best:
        faults.append(f"cost {cost} differs from the 16-bit optimum {best}")
    unlimited, depth = huffman_cost(leaf_weights)
    if depth <= LIMIT and cost != unlimited:
        faults.append(f"cost {cost} differs from the Huffman cost {unlimited} at depth {depth}")
    return faults
