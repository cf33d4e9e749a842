"""Segmented SECDED code of the table words (see doc/ecc.rst)."""

SEG_W = 64


def _positions(count):
    out, pos = [], 2
    while len(out) < count:
        pos += 1
        if pos & (pos - 1):
            out.append(pos)
    return out


_POS = _positions(SEG_W)


def hamming_w(k):
    r = 0
    while (1 << r) < k + r + 1:
        r += 1
    return r


def segments(data_w):
    full, rest = divmod(data_w, SEG_W)
    return [SEG_W] * full + ([rest] if rest else [])


def check_w(data_w):
    return sum(hamming_w(k) + 1 for k in segments(data_w))


def word_w(data_w):
    return data_w + check_w(data_w)


def encode(data, data_w):
    """Stored word: {check(S-1), ..., check(0), data}."""
    word, off, low = data, data_w, 0
    for k in segments(data_w):
        seg = (data >> low) & ((1 << k) - 1)
        r = hamming_w(k)
        ham = 0
        for j in range(r):
            bit = 0
            for i in range(k):
                if (_POS[i] >> j) & 1 and (seg >> i) & 1:
                    bit ^= 1
            ham |= bit << j
        parity = (bin(seg).count("1") + bin(ham).count("1")) & 1
        word |= (ham | (parity << r)) << off
        off += r + 1
        low += k
    return word
