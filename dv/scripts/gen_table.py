#!/usr/bin/env python3
# =============================================================================
# gen_table.py : Test tables from fixed seeds, with a sort cross-check
# =============================================================================

import argparse
import ctypes
import json
import pathlib
import sys

import numpy as np

KINDS = {"uint": 0, "sint": 1, "float32": 2, "float64": 3, "string": 4}


# =============================================================================
# Value generation
# =============================================================================

def zipf_ranks(rng, rows, domain, exponent=1.0):
    weights = 1.0 / np.arange(1, domain + 1, dtype=np.float64) ** exponent
    weights /= weights.sum()
    return rng.choice(domain, size=rows, p=weights)


# Group g shares exactly prefixes[g] bytes with the stem, a length of width
# gives keys equal to the stem. Tail letters lie on both sides of the stem
# letters, so the groups interleave in key order. With pick "sequence" row r
# takes dictionary word r, so a table no longer than the dictionary holds
# distinct words.
def shared_prefix_keys(rng, rows, width, spec):
    words = np.random.default_rng(spec.get("dict_seed", 1))
    stem = np.frombuffer(b"mnop", dtype=np.uint8)[words.integers(0, 4, size=width)]
    tails = np.frombuffer(b"abcdwxyz", dtype=np.uint8)
    lengths = spec["prefixes"]
    domain = spec.get("domain", 16)
    groups = []
    for length in lengths:
        group = tails[words.integers(0, 8, size=(domain, width))]
        group[:, :length] = stem[:length]
        groups.append(group)
    dictionary = np.concatenate(groups, axis=0)
    if spec.get("pick") == "sequence":
        return dictionary[np.arange(rows) % dictionary.shape[0]]
    return dictionary[rng.integers(0, dictionary.shape[0], size=rows)]


MASK64 = (1 << 64) - 1
GOLDEN = 0x9E3779B97F4A7C15


def rotl5(x):
    return ((x << 5) | (x >> 59)) & MASK64


def fold(key):
    x = 0
    padded = bytes(key) + bytes(-len(key) % 8)
    for j in range(0, len(padded), 8):
        x = rotl5(x) ^ int.from_bytes(padded[j:j + 8], "big")
    return x


def mix(x):
    x ^= x >> 31
    x = (x * GOLDEN) & MASK64
    return x ^ (x >> 29)


def unmix(h):
    x = h ^ (h >> 29) ^ (h >> 58)
    x = (x * pow(GOLDEN, -1, 1 << 64)) & MASK64
    return x ^ (x >> 31) ^ (x >> 62)


def key_hash(key):
    return mix(fold(key))


# Two keys of one stem whose hashes differ only in bit 0, so that no
# partition bit can separate them. The second key changes its last word.
def hash_pair(width, stem_letter):
    first = bytes([stem_letter]) * (width - 1) + b"a"
    head = fold(first[:width - 8]) if width > 8 else 0
    last = unmix(key_hash(first) ^ 1) ^ rotl5(head)
    second = first[:width - 8] + last.to_bytes(8, "big")
    assert key_hash(second) == key_hash(first) ^ 1
    return first, second


# Groups of 16 rows, as the run generator sees them, either share one 8-byte
# stem (tied), all take a random prefix (distinct) or mix the two. Tails come
# from a small dictionary, so equal keys recur within a group and across runs.
def mixed_group_keys(rng, rows, width, spec):
    words = np.random.default_rng(spec.get("dict_seed", 1))
    letters = np.frombuffer(b"abcdefgh", dtype=np.uint8)
    stems = letters[words.integers(0, 8, size=(spec.get("stems", 4), 8))]
    tails = letters[words.integers(0, 8, size=(spec.get("tails", 12), width - 8))]
    weights = np.array(spec.get("weights", [0.2, 0.2, 0.6]), dtype=np.float64)
    data = np.empty((rows, width), dtype=np.uint8)
    modes = []
    for start in range(0, rows, 16):
        count = min(16, rows - start)
        mode = int(rng.choice(3, p=weights / weights.sum()))
        tied = np.zeros(count, dtype=bool)
        if mode == 0:
            tied[:] = True
        elif mode == 2 and count >= 4:
            tied[rng.permutation(count)[: rng.integers(2, count - 1)]] = True
        prefix = letters[rng.integers(0, 8, size=(count, 8))]
        prefix[tied] = stems[rng.integers(0, len(stems))]
        data[start:start + count, :8] = prefix
        data[start:start + count, 8:] = tails[rng.integers(0, len(tails), size=count)]
        modes.append(mode)
    counts = np.bincount(np.array(modes, dtype=np.int64), minlength=3)
    print(f"  groups tied {counts[0]}, distinct {counts[1]}, mixed {counts[2]}")
    return data

# Another key of the same fold, so of the same hash H: word 0 changes by d
# and word 1 by d rotated left by 5
def fold_twin(key, d):
    first = int.from_bytes(key[0:8], "big") ^ d
    second = int.from_bytes(key[8:16], "big") ^ rotl5(d)
    twin = first.to_bytes(8, "big") + second.to_bytes(8, "big") + bytes(key[16:])
    assert key_hash(twin) == key_hash(bytes(key)) and twin != bytes(key)
    return twin


def dictionary_words(spec, width):
    words = np.random.default_rng(spec.get("dict_seed", 1))
    alphabet = np.frombuffer(b"abcdefgh", dtype=np.uint8)
    return alphabet[words.integers(0, 8, size=(spec.get("domain", 16), width))]


def column_values(rng, rows, spec):
    kind = spec["kind"]
    width = spec["width"]
    dist = spec.get("dist", "uniform")
    if kind == "string":
        if dist == "dominant":
            # one key in most rows, dictionary words at random positions
            data = dictionary_words(spec, width)[rng.integers(0, spec.get("domain", 16), size=rows)]
            data[rng.permutation(rows)[: spec["dominant_rows"]]] = ord("k")
            return data
        if dist == "hash_pair":
            # the pair alternates over the first pair_rows rows
            pair = np.frombuffer(b"".join(hash_pair(width, ord("q"))), dtype=np.uint8)
            data = dictionary_words(spec, width)[rng.integers(0, spec.get("domain", 16), size=rows)]
            count = spec["pair_rows"]
            data[:count] = pair.reshape(2, width)[np.arange(count) % 2]
            return data
        if dist == "fold_twins":
            # odd dictionary words are twins of the even words before them
            words = dictionary_words(spec, width)
            changes = np.random.default_rng(spec.get("dict_seed", 1) + 1)
            for i in range(0, words.shape[0] - 1, 2):
                d = int(changes.integers(1, 1 << 63))
                twin = fold_twin(words[i].tobytes(), d)
                words[i + 1] = np.frombuffer(twin, dtype=np.uint8)
            return words[rng.integers(0, words.shape[0], size=rows)]
        if dist == "equal":
            data = np.full((rows, width), ord("k"), dtype=np.uint8)
        elif dist == "small":
            # a dictionary from its own seed, so that two tables share keys
            words = np.random.default_rng(spec.get("dict_seed", 1))
            alphabet = np.frombuffer(b"abcdefgh", dtype=np.uint8)
            dictionary = alphabet[words.integers(0, 8, size=(spec.get("domain", 16), width))]
            dictionary[:, : spec.get("prefix", 0)] = ord("p")
            data = dictionary[rng.integers(0, dictionary.shape[0], size=rows)]
        elif dist == "prefixes":
            data = shared_prefix_keys(rng, rows, width, spec)
        elif dist == "mixed_groups":
            data = mixed_group_keys(rng, rows, width, spec)
        else:
            alphabet = np.frombuffer(b"abcdefgh", dtype=np.uint8)
            data = alphabet[rng.integers(0, 8, size=(rows, width))]
            # short common prefixes make the tie-break path work
            data[:, : width // 2] = ord("a")
        return data.reshape(rows, width)

    if kind in ("float32", "float64"):
        ftype = np.float32 if kind == "float32" else np.float64
        values = rng.normal(0.0, 100.0, size=rows).astype(ftype)
        if dist == "special":
            specials = np.array([0.0, -0.0, np.inf, -np.inf, np.nan, -np.nan, 1.0, -1.0],
                                dtype=ftype)
            pick = rng.integers(0, len(specials), size=rows)
            mask = rng.random(rows) < 0.5
            values[mask] = specials[pick[mask]]
            # a NaN with another payload must still land on the canonical NaN
            utype = np.uint32 if kind == "float32" else np.uint64
            raw = values.view(utype)
            odd = np.isnan(values) & (rng.random(rows) < 0.5)
            raw[odd] |= utype(1)
        return values.view(np.uint8).reshape(rows, width)

    bits = 8 * width
    utype = {1: np.uint8, 2: np.uint16, 4: np.uint32, 8: np.uint64}[width]
    if dist == "equal":
        raw = np.full(rows, 0x5A, dtype=np.uint64)
    elif dist == "sorted":
        raw = np.arange(rows, dtype=np.uint64)
    elif dist == "period":
        # row index modulo the period, shifted by a signed offset
        raw = (np.arange(rows, dtype=np.int64) % spec["period"] + spec.get("offset", 0)).astype(np.uint64)
    elif dist == "zipf":
        raw = zipf_ranks(rng, rows, spec.get("domain", 1 << 16)).astype(np.uint64)
    elif dist == "small":
        raw = rng.integers(0, spec.get("domain", 16), size=rows, dtype=np.uint64)
    else:
        raw = rng.integers(0, 1 << 63, size=rows, dtype=np.uint64) * np.uint64(2)
        raw ^= rng.integers(0, 2, size=rows, dtype=np.uint64)
    raw = raw & np.uint64((1 << bits) - 1) if bits < 64 else raw
    return raw.astype(utype).view(np.uint8).reshape(rows, width)


# =============================================================================
# Independent key normalization
# =============================================================================

def normalize(values, nulls, kind, width, descending, nulls_last, nullable):
    rows = values.shape[0]
    if kind == "string":
        body = values.copy()
    else:
        big = values[:, ::-1].copy()
        if kind == "sint":
            big[:, 0] ^= 0x80
        elif kind in ("float32", "float64"):
            utype = ">u4" if kind == "float32" else ">u8"
            word = big.copy().view(utype).reshape(rows)
            exp_mask = 0x7F800000 if kind == "float32" else 0x7FF0000000000000
            man_mask = 0x007FFFFF if kind == "float32" else 0x000FFFFFFFFFFFFF
            sign = 0x80000000 if kind == "float32" else 0x8000000000000000
            qnan = 0x7FC00000 if kind == "float32" else 0x7FF8000000000000
            ones = (1 << (8 * width)) - 1
            out = []
            for w in word.tolist():
                if (w & exp_mask) == exp_mask and (w & man_mask):
                    w = qnan
                if w == sign:
                    w = 0
                w = (~w & ones) if (w & sign) else (w ^ sign)
                out.append(w)
            big = np.array(out, dtype=np.uint64).astype(utype).view(np.uint8).reshape(rows, width)
        body = big
    if descending:
        body = body ^ np.uint8(0xFF)
    body = np.where(nulls[:, None], np.uint8(0), body).astype(np.uint8)
    if not nullable:
        return body
    flag = np.where(nulls, 1 if nulls_last else 0, 0 if nulls_last else 1).astype(np.uint8)
    return np.concatenate([flag[:, None], body], axis=1)


def stable_order(keys):
    # least significant 8-byte word first, each pass a stable argsort
    rows, length = keys.shape
    padded = np.zeros((rows, (length + 7) // 8 * 8), dtype=np.uint8)
    padded[:, :length] = keys
    words = padded.view(">u8")
    order = np.arange(rows)
    for w in range(words.shape[1] - 1, -1, -1):
        order = order[np.argsort(words[order, w], kind="stable")]
    return order


# =============================================================================
# Cross-check against the C model
# =============================================================================

class KeyDef(ctypes.Structure):
    _fields_ = [(name, ctypes.c_uint8) for name in
                ("column", "kind", "width", "descending", "nulls_last", "nullable")]


def cross_check(library, name, keys, columns, key_specs, rng):
    model = ctypes.CDLL(str(library))
    rows, key_bytes = keys.shape
    order = stable_order(keys)
    model_order = np.zeros(max(rows, 1), dtype=np.uint64)
    flat = np.ascontiguousarray(keys)
    model.opw_sort_order(flat.ctypes.data_as(ctypes.c_void_p), ctypes.c_uint64(rows),
                         ctypes.c_int(key_bytes), model_order.ctypes.data_as(ctypes.c_void_p))
    if rows and not np.array_equal(order, model_order[:rows].astype(np.int64)):
        first = int(np.argmax(order != model_order[:rows].astype(np.int64)))
        print(f"{name}: model sort order differs from NumPy at output row {first}")
        return False

    sample = rng.choice(rows, size=min(rows, 500), replace=False) if rows else []
    for row in sample:
        encoded = bytearray()
        for spec in key_specs:
            values, nulls, column = columns[spec["column"]]
            key = KeyDef(spec["column"], KINDS[column["kind"]], column["width"],
                         int(spec.get("descending", False)), int(spec.get("nulls_last", False)),
                         int(column.get("nulls", 0.0) > 0))
            out = (ctypes.c_uint8 * 80)()
            raw = (ctypes.c_uint8 * 64)(*values[row].tolist())
            length = model.opw_encode_key(ctypes.byref(key), raw, int(nulls[row]), out)
            encoded += bytes(out[:length])
        if bytes(encoded) != keys[row].tobytes():
            print(f"{name}: model key of row {row} is {bytes(encoded).hex()}, "
                  f"NumPy gives {keys[row].tobytes().hex()}")
            return False
    return True


# =============================================================================
# Case files
# =============================================================================

def generate(case_path, out_root, library):
    spec = json.loads(case_path.read_text())
    name = case_path.stem
    rng = np.random.default_rng(spec["seed"])
    rows = spec["rows"]
    folder = out_root / name
    folder.mkdir(parents=True, exist_ok=True)

    columns = []
    lines = [f"rows {rows}"]
    for index, column in enumerate(spec["columns"]):
        values = column_values(rng, rows, column)
        null_rate = column.get("nulls", 0.0)
        nulls = rng.random(rows) < null_rate if null_rate > 0 else np.zeros(rows, dtype=bool)
        values.tofile(folder / f"column{index}.bin")
        if null_rate > 0:
            np.packbits(nulls, bitorder="little").tofile(folder / f"nulls{index}.bin")
        columns.append((values, nulls, column))
        lines.append(f"column {index} {KINDS[column['kind']]} {column['width']} "
                     f"{column['width']} {int(null_rate > 0)}")

    key_parts = []
    for key in spec.get("keys", []):
        values, nulls, column = columns[key["column"]]
        lines.append(f"key {key['column']} {KINDS[column['kind']]} {column['width']} "
                     f"{int(key.get('descending', False))} {int(key.get('nulls_last', False))}")
        key_parts.append(normalize(values, nulls, column["kind"], column["width"],
                                   key.get("descending", False), key.get("nulls_last", False),
                                   null_rate_of(column) > 0))
    # A row-ID list turns the scan into a gather
    if spec.get("gather"):
        rowids = rng.integers(0, max(rows, 1), size=spec["gather"], dtype=np.uint64)
        rowids.tofile(folder / "rowids.bin")
        lines.append(f"rowids {spec['gather']}")
    (folder / "table.txt").write_text("\n".join(lines) + "\n")

    if key_parts and library:
        keys = np.concatenate(key_parts, axis=1)
        if not cross_check(library, name, keys, columns, spec["keys"], rng):
            return False
    return True


# The hash of section 11.1 against its worked examples and the C model
def check_hash(library):
    examples = [("01020304", 0x8242E839C1871F46), ("0000000000000001", 0x9E3779BD8EF1B1DE),
                ("0102030405060708090A0B0C", 0x6BF4D42CEAF02D70)]
    ok = all(key_hash(bytes.fromhex(key)) == value for key, value in examples)
    if library:
        model = ctypes.CDLL(str(library))
        model.opw_key_hash.restype = ctypes.c_uint64
        for key in [bytes.fromhex(k) for k, _ in examples] + list(hash_pair(64, ord("q"))):
            buffer = (ctypes.c_uint8 * len(key))(*key)
            ok &= model.opw_key_hash(buffer, ctypes.c_int(len(key))) == key_hash(key)
    if not ok:
        print("partition hash differs from the examples or the model")
    return ok


def null_rate_of(column):
    return column.get("nulls", 0.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--out", required=True)
    parser.add_argument("--model", help="shared library of the C model")
    parser.add_argument("--group", default="test")
    arguments = parser.parse_args()

    out_root = pathlib.Path(arguments.out)
    ok = check_hash(arguments.model)
    for case_path in sorted(pathlib.Path(arguments.cases).glob("*.json")):
        group = json.loads(case_path.read_text()).get("group", "test")
        if group != arguments.group:
            continue
        passed = generate(case_path, out_root, arguments.model)
        print(f"{case_path.stem:32s} {'ok' if passed else 'MISMATCH'}")
        ok &= passed
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
