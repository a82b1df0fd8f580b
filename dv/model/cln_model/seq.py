import numpy as np

A, C, G, T, N = range(5)
LETTERS = "ACGTN"
IUPAC = {A: 1, C: 2, G: 4, T: 8}
COMPLEMENT = np.array([T, G, C, A, N], dtype=np.uint8)


def as_symbols(symbols):
    return np.asarray(symbols, dtype=np.uint8).reshape(-1)


def from_string(text):
    codes = {letter: code for code, letter in enumerate(LETTERS)}
    return np.array([codes.get(letter, N) for letter in text.upper()], dtype=np.uint8)


def to_string(symbols):
    return "".join(LETTERS[symbol] if symbol < len(LETTERS) else "?" for symbol in as_symbols(symbols))


def random_dna(rng, n):
    return rng.integers(0, 4, size=n, dtype=np.uint8)


def random_protein(rng, n, alphabet=20):
    return rng.integers(0, alphabet, size=n, dtype=np.uint8)


def revcomp(symbols):
    return COMPLEMENT[as_symbols(symbols)[::-1]]


# packing

def encode_2bit(symbols, offset=0):
    symbols = as_symbols(symbols)
    if symbols.size and symbols.max() > T:
        raise ValueError("two-bit encoding holds A, C, G and T only")
    if not 0 <= offset <= 3:
        raise ValueError("two-bit offset is 0 to 3")
    fields = np.zeros(-(-(symbols.size + offset) // 4) * 4, dtype=np.uint8)
    fields[offset:offset + symbols.size] = symbols
    fields = fields.reshape(-1, 4)
    packed = fields[:, 0] << 6 | fields[:, 1] << 4 | fields[:, 2] << 2 | fields[:, 3]
    return packed.astype(np.uint8).tobytes()


def encode_4bit(symbols, offset=0, n_code=15):
    symbols = as_symbols(symbols)
    if not 0 <= offset <= 1:
        raise ValueError("four-bit offset is 0 or 1")
    codes = np.array([IUPAC[A], IUPAC[C], IUPAC[G], IUPAC[T], n_code], dtype=np.uint8)
    fields = np.zeros(-(-(symbols.size + offset) // 2) * 2, dtype=np.uint8)
    fields[offset:offset + symbols.size] = codes[symbols]
    fields = fields.reshape(-1, 2)
    return (fields[:, 0] << 4 | fields[:, 1]).astype(np.uint8).tobytes()


def encode_protein(symbols):
    symbols = as_symbols(symbols)
    if symbols.size and symbols.max() > 31:
        raise ValueError("protein symbols are 0 to 31")
    return symbols.tobytes()


def decode_2bit(data, n, offset=0):
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    fields = np.stack([raw >> 6, raw >> 4 & 3, raw >> 2 & 3, raw & 3], axis=1).reshape(-1)
    return fields[offset:offset + n].astype(np.uint8)


def decode_4bit(data, n, offset=0):
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    fields = np.stack([raw >> 4, raw & 15], axis=1).reshape(-1)[offset:offset + n]
    lookup = np.full(16, N, dtype=np.uint8)
    for symbol, code in IUPAC.items():
        lookup[code] = symbol
    return lookup[fields]


def decode_protein(data, n):
    return (np.frombuffer(bytes(data), dtype=np.uint8)[:n] & 31).astype(np.uint8)


def packed_bytes(n, four_bit=False, offset=0, protein=False):
    if protein:
        return n
    per_byte = 2 if four_bit else 4
    return -(-(n + offset) // per_byte)


def symbol_bytes(n, four_bit=False, offset=0, protein=False):
    # byte index of every stored symbol, for turning failed read beats into symbol marks
    index = np.arange(n)
    if protein:
        return index
    return (index + offset) // (2 if four_bit else 4)
