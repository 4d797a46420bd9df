#!/usr/bin/env python3
import argparse
import pathlib
import subprocess
import sys

import galois
import numpy as np

GF2 = galois.GF(2)
LINE_ADDR_BITS = 42
CAPACITIES_KIB = (2048, 256)
BANKS = (1, 2, 4, 8)
WAYS = (16, 8)
CHOICE_FEEDBACK = 0x80200003


def geometries():
    seen = set()
    for capacity in CAPACITIES_KIB:
        for r in BANKS:
            for ways in WAYS:
                sets = capacity * 1024 // (64 * ways * r)
                if sets >= 2 and sets not in seen:
                    seen.add(sets)
                    yield sets


def lfsr_step(state):
    feedback = ((state >> 63) ^ (state >> 62) ^ (state >> 60) ^ (state >> 59)) & 1
    return ((state << 1) & (2**64 - 1)) | feedback


def hash_matrix(salt_left, index_bits, tag_bits):
    columns = []
    state = salt_left
    for _ in range(tag_bits):
        columns.append([(state >> b) & 1 for b in range(index_bits)])
        state = lfsr_step(state)
    return GF2(np.array(columns, dtype=np.uint8).T)


def bits_of(value, width):
    return GF2(np.array([(value >> j) & 1 for j in range(width)], dtype=np.uint8))


def value_of(vector):
    return sum(int(bit) << position for position, bit in enumerate(np.asarray(vector)))


def is_toeplitz(matrix):
    rows, columns = matrix.shape
    return all(matrix[b, j] == matrix[b + 1, j + 1]
               for b in range(rows - 1) for j in range(columns - 1))


def key_stream_from_matrix(matrix):
    # the first column read bottom-up, then the first row left to right
    rows, columns = matrix.shape
    stream = [int(matrix[rows - 1 - m, 0]) for m in range(rows)]
    stream += [int(matrix[0, j]) for j in range(1, columns)]
    return sum(bit << position for position, bit in enumerate(stream))


def derive_salts(words, r, index_bits):
    position = 0
    banks = []
    for _ in range(r):
        left = 0
        while left == 0:
            if position + 2 > len(words):
                return None
            left = words[position] | (words[position + 1] << 32)
            position += 2
        if position + 1 > len(words):
            return None
        banks.append((left, words[position] & ((1 << index_bits) - 1)))
        position += 1
    seed = 0
    while seed == 0:
        if position + 1 > len(words):
            return None
        seed = words[position]
        position += 1
    return position, seed, banks


def choice_draws(seed, r, count):
    state = seed
    draws = []
    for _ in range(count):
        for _ in range(8):
            state = (state >> 1) ^ CHOICE_FEEDBACK if state & 1 else state >> 1
        draws.append(state & (r - 1))
    return draws


class Model:
    def __init__(self, path):
        self.path = path

    def ask(self, commands):
        result = subprocess.run([self.path], input="\n".join(commands) + "\n",
                                capture_output=True, text=True, timeout=300, check=False)
        if result.returncode != 0:
            raise RuntimeError(f"model CLI failed: {result.stderr.strip()}")
        answers = result.stdout.splitlines()
        if len(answers) != len(commands):
            raise RuntimeError(f"model CLI gave {len(answers)} answers to {len(commands)} commands")
        return answers


def special_salts(rng):
    salts = [1, 1 << 63, 2**64 - 1, 0x8000000000000001, 0xAAAAAAAAAAAAAAAA, 0x5555555555555555]
    salts += [int(value) for value in rng.integers(1, 2**63, size=10, dtype=np.int64)]
    salts += [int(value) << 1 | 1 for value in rng.integers(1, 2**63, size=10, dtype=np.int64)]
    return salts


def check_geometry(model, sets, rng, tags_per_salt, failures):
    index_bits = sets.bit_length() - 1
    tag_bits = LINE_ADDR_BITS - index_bits
    index_mask = (1 << index_bits) - 1
    checked = 0

    for salt_left in special_salts(rng):
        matrix = hash_matrix(salt_left, index_bits, tag_bits)
        if not is_toeplitz(matrix):
            failures.append(f"sets={sets} salt=0x{salt_left:x}: matrix is not Toeplitz")
        expected_ks = key_stream_from_matrix(matrix)

        tags = [0, 2**tag_bits - 1] + [1 << j for j in range(tag_bits)]
        tags += [int(value) for value in rng.integers(0, 2**tag_bits, size=tags_per_salt,
                                                      dtype=np.int64)]
        rights = [int(value) for value in rng.integers(0, sets, size=len(tags))]
        sets_of = [int(value) for value in rng.integers(0, sets, size=len(tags))]

        commands = []
        for tag, right, target in zip(tags, rights, sets_of):
            line = (tag << index_bits) | (tag * 0x9E3779B1 & index_mask)
            commands.append(f"hash {sets} {salt_left:#x} {tag:#x}")
            commands.append(f"set {sets} {salt_left:#x} {right:#x} {line:#x}")
            commands.append(f"restore {sets} {salt_left:#x} {right:#x} {target:#x} {tag:#x}")
        answers = model.ask(commands)

        for number, (tag, right, target) in enumerate(zip(tags, rights, sets_of)):
            expected_hash = value_of(matrix @ bits_of(tag, tag_bits))
            ks, hash_ks, hash_columns = (int(word, 0) for word in answers[3 * number].split())
            line = (tag << index_bits) | (tag * 0x9E3779B1 & index_mask)
            expected_set = expected_hash ^ right ^ (line & index_mask)
            expected_line = (tag << index_bits) | (target ^ right ^ expected_hash)
            got_set = int(answers[3 * number + 1], 0)
            got_line = int(answers[3 * number + 2], 0)
            where = f"sets={sets} salt=0x{salt_left:x} tag=0x{tag:x}"
            if ks != expected_ks:
                failures.append(f"{where}: ks 0x{ks:x}, expected 0x{expected_ks:x}")
            if hash_ks != expected_hash or hash_columns != expected_hash:
                failures.append(f"{where}: H 0x{hash_ks:x} (columns 0x{hash_columns:x}), "
                                f"expected 0x{expected_hash:x}")
            if got_set != expected_set:
                failures.append(f"{where}: set 0x{got_set:x}, expected 0x{expected_set:x}")
            if got_line != expected_line:
                failures.append(f"{where}: restored 0x{got_line:x}, expected 0x{expected_line:x}")
            checked += 1
    return checked


def check_salts(model, rng, failures):
    commands = []
    expected = []
    for r in BANKS:
        for sets in geometries():
            index_bits = sets.bit_length() - 1
            words = [int(value) for value in rng.integers(0, 2**32, size=4 * r + 8, dtype=np.int64)]
            # force rejections of a zero salt_left and of a zero seed
            zero_bank = int(rng.integers(0, r))
            words[3 * zero_bank:3 * zero_bank] = [0, 0]
            words[3 * r + 2:3 * r + 2] = [0, 0]
            words[3 * zero_bank + 4] = 0
            commands.append(f"salts {r} {sets} " + " ".join(f"{word:#x}" for word in words))
            expected.append((r, sets, derive_salts(words, r, index_bits)))
            commands.append(f"salts {r} {sets} " + " ".join(f"{word:#x}" for word in words[:3 * r]))
            expected.append((r, sets, derive_salts(words[:3 * r], r, index_bits)))
    answers = model.ask(commands)

    for (r, sets, draw), answer in zip(expected, answers):
        index_bits = sets.bit_length() - 1
        if draw is None:
            if answer != "incomplete":
                failures.append(f"salts r={r} sets={sets}: '{answer}', expected incomplete")
            continue
        used, seed, banks = draw
        fields = answer.split()
        want = [used, seed]
        for left, right in banks:
            matrix = hash_matrix(left, index_bits, LINE_ADDR_BITS - index_bits)
            want += [left, right, key_stream_from_matrix(matrix)]
        got = [int(fields[0])] + [int(word, 0) for word in fields[1:]]
        if got != want:
            failures.append(f"salts r={r} sets={sets}: {got}, expected {want}")
    return len(expected)


def check_choice(model, rng, failures):
    commands = []
    expected = []
    for r in BANKS:
        for seed in [1, 0xFFFFFFFF] + [int(value) for value in rng.integers(1, 2**32, size=4)]:
            commands.append(f"choice {r} {seed:#x} 64")
            expected.append(choice_draws(seed, r, 64))
    answers = model.ask(commands)
    for command, want, answer in zip(commands, expected, answers):
        got = [int(word) for word in answer.split()]
        if got != want:
            failures.append(f"{command}: {got}, expected {want}")
    return len(expected)


def build_cli(folder):
    root = pathlib.Path(__file__).resolve().parents[2]
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    program = folder / "cht_hash_cli"
    subprocess.run(["g++", "-std=c++17", "-O2", "-Wall", "-Werror", f"-I{root / 'dv/model'}",
                    str(root / "dv/hash/cht_hash_cli.cpp"), str(root / "dv/model/cht_hash_model.cpp"),
                    "-o", str(program)], check=True)
    return str(program)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cli", help="hash model command-line program, built when not given")
    parser.add_argument("--build", default="build/hash", help="folder for the program built here")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tags", type=int, default=64, help="random tags for each salt")
    arguments = parser.parse_args()

    rng = np.random.default_rng(arguments.seed)
    model = Model(arguments.cli or build_cli(arguments.build))
    failures = []

    hashes = sum(check_geometry(model, sets, rng, arguments.tags, failures) for sets in geometries())
    draws = check_salts(model, rng, failures)
    streams = check_choice(model, rng, failures)

    for failure in failures[:50]:
        print("FAIL", failure)
    print(f"check_hash: {hashes} hashes over sets {sorted(geometries())}, {draws} salt draws, "
          f"{streams} choice streams, {len(failures)} mismatches")
    return 1 if failures or hashes == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
