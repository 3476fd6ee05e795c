#!/usr/bin/env python3
"""Cross-check the C reference model with reedsolo, galois and cryptography."""

import argparse
import pathlib
import sys
import zlib

import galois
import numpy as np
import reedsolo
from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

ROW = 4080
FRAME = 4 * ROW
PAY_FIRST = 16
PAY_LAST = 3824
SMF_FRAMES = 16


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", message)


def at(row, col):
    return row * ROW + col - 1


SOH = [at(1, 1), at(1, 2), at(2, 13), at(2, 14)] + [at(3, c) for c in range(9, 15)]
AAD = [at(0, 15), at(0, 16), at(1, 15), at(1, 16), at(2, 10), at(2, 11),
       at(2, 15), at(2, 16), at(3, 15), at(3, 16)]


def payload(frame):
    return b"".join(frame[r * ROW + PAY_FIRST:r * ROW + PAY_LAST] for r in range(4))


def bip8(frame):
    rows = np.frombuffer(frame, dtype=np.uint8).reshape(4, ROW)
    return int(np.bitwise_xor.reduce(rows[:, 14:3824], axis=None))


def check_rs(tally, path):
    field = galois.GF(2**8, irreducible_poly=0x11D)
    tally.check(int(field.primitive_element) == 2, "galois primitive element is not 2")
    gal = galois.ReedSolomon(255, 239, field=field, alpha=field(2), c=0)
    generator = gal.generator_poly
    tally.check(generator.degree == 16 and all(generator(field(2) ** i) == 0 for i in range(16)),
                "galois generator roots are not alpha^0..alpha^15")
    rso = reedsolo.RSCodec(nsym=16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)

    stats = {}
    gal_lines = []
    for number, line in enumerate(path.read_text().splitlines()):
        errors, result, received, corrected = line.split()
        errors, result = int(errors), int(result)
        received = bytes.fromhex(received)
        corrected = bytes.fromhex(corrected)
        where = f"rs line {number + 1} ({errors} errors)"

        # both libraries encode the model's codeword to itself
        if errors == 0:
            tally.check(bytes(rso.encode(received[:239])) == received, where + ": reedsolo encode")
            tally.check(bytes(gal.encode(field(list(received[:239])))) == received,
                        where + ": galois encode")

        try:
            _, rs_word, errata = rso.decode(bytearray(received))
            rs_result = len(errata)
            rs_word = bytes(rs_word)
        except reedsolo.ReedSolomonError:
            rs_result = -1
            rs_word = received
        tally.check(rs_result == result, f"{where}: reedsolo {rs_result}, model {result}")
        tally.check(rs_word == corrected, where + ": reedsolo codeword differs")

        if number % 3 == 0:
            gal_lines.append((where, received, corrected, result))

        total, bad = stats.get(errors, (0, 0))
        stats[errors] = (total + 1, bad + (result < 0))

    # galois decodes every third codeword in one call, because each call is slow
    words = field(np.array([list(g[1]) for g in gal_lines], dtype=np.uint8))
    gal_words, gal_results = gal.decode(words, output="codeword", errors=True)
    for (where, received, corrected, result), gal_word, gal_result in zip(
            gal_lines, gal_words, gal_results):
        gal_result = int(gal_result)
        tally.check(gal_result == result, f"{where}: galois {gal_result}, model {result}")
        gal_word = bytes(np.asarray(gal_word, dtype=np.uint8)) if gal_result >= 0 else received
        tally.check(gal_word == corrected, where + ": galois codeword differs")

    for errors in sorted(stats):
        total, bad = stats[errors]
        print(f"rs: {errors:2d} errors, {total} codewords, {bad} uncorrectable")
    return rso


def check_gcm(tally, path):
    for number, line in enumerate(path.read_text().splitlines()):
        key, aid, ctr, aad, plain, cipher, tag = line.split()
        iv = bytes.fromhex(aid) + bytes.fromhex(ctr)
        sealed = AESGCM(bytes.fromhex(key)).encrypt(iv, bytes.fromhex(plain), bytes.fromhex(aad))
        tally.check(sealed[:-16] == bytes.fromhex(cipher), f"gcm sample {number}: ciphertext")
        tally.check(sealed[-16:] == bytes.fromhex(tag), f"gcm sample {number}: tag")
        print(f"gcm: sample {number} tag {tag}")


def check_tx(tally, path, rso):
    blob = path.read_bytes()
    key = blob[:32]
    aid = blob[32:36]
    count = int.from_bytes(blob[36:40], "big")
    frames = []
    offset = 40
    for _ in range(count):
        frames.append((blob[offset:offset + FRAME], blob[offset + FRAME:offset + 2 * FRAME]))
        offset += 2 * FRAME

    # every frame: FAS and SM BIP-8 two frames on, parity of the first four
    for n, (client, otu) in enumerate(frames):
        tally.check(otu[:7] == bytes.fromhex("f6f6f6282828") + client[6:7], f"frame {n}: FAS/MFAS")
        for r in range(4 if n < 4 else 0):
            for k in range(16):
                word = otu[r * ROW + k:(r + 1) * ROW:16]
                tally.check(rso.check(bytearray(word))[0], f"frame {n} row {r} codeword {k}")
        if n >= 2:
            tally.check(otu[at(0, 9)] == bip8(frames[n - 2][1]), f"frame {n}: SM BIP-8")

    # each SMF whose header and tag are both in the file
    aesgcm = AESGCM(key)
    checked = 0
    for start in range(count):
        if frames[start][1][6] & 15 or start < 2 or start + SMF_FRAMES + 1 >= count:
            continue
        header = bytes(frames[start - 1][1][p] for p in SOH)
        if bytes(frames[start - 2][1][p] for p in SOH) != header or header[0] >> 4 != 1:
            continue
        smf = [f[1] for f in frames[start:start + SMF_FRAMES]]
        aad = b"".join(bytes(f[p] for p in AAD) for f in smf) + header
        tag = (bytes(frames[start + SMF_FRAMES][1][p] for p in SOH[:10])
               + bytes(frames[start + SMF_FRAMES + 1][1][p] for p in SOH[:6]))
        cipher = b"".join(payload(f) for f in smf)
        try:
            plain = aesgcm.decrypt(aid + header[1:9], cipher + tag, aad)
        except InvalidTag:
            tally.check(False, f"SMF at frame {start}: tag does not verify")
            continue
        expect = b"".join(payload(f[0]) for f in frames[start:start + SMF_FRAMES])
        tally.check(plain == expect, f"SMF at frame {start}: plaintext differs")
        print(f"tx: SMF at frame {start}, key {header[0] & 1}, counter {header[1:9].hex()}, "
              f"tag {tag.hex()} verified")
        checked += 1
    tally.check(checked >= 3, f"only {checked} SMFs verified")


def unstuff(wire):
    out = bytearray()
    escape = False
    for byte in wire:
        if escape:
            out.append(byte ^ 0x20)
            escape = False
        elif byte == 0x7D:
            escape = True
        else:
            out.append(byte)
    return bytes(out), escape


def check_kex(tally, path):
    lengths = []
    for number, line in enumerate(path.read_text().splitlines()):
        key, ident, seq, kind, inject, plain, cipher, tag, wire = line.split()
        plain, cipher, tag, wire = (bytes.fromhex(x) for x in (plain, cipher, tag, wire))
        where = f"channel sample {number} ({len(plain)} bytes)"
        header = bytes([int(kind, 16), 0]) + len(plain).to_bytes(2, "big") + bytes.fromhex(seq)
        sealed = AESGCM(bytes.fromhex(key)).encrypt(bytes.fromhex(ident + seq), plain, header)
        tally.check(sealed[:-16] == cipher, where + ": ciphertext")
        tally.check(sealed[-16:] == tag, where + ": tag")

        # the wire: no flag, escapes only for 0x7E and 0x7D, header, ciphertext, tag, FCS
        frame, dangling = unstuff(wire)
        tally.check(0x7E not in wire and not dangling, where + ": flag or open escape on the wire")
        restuffed = b"".join(bytes([0x7D, b ^ 0x20]) if b in (0x7E, 0x7D) else bytes([b])
                             for b in frame)
        tally.check(restuffed == wire, where + ": stuffing")
        sent_tag = bytes([tag[0] ^ int(inject)]) + tag[1:]
        body = header + cipher + sent_tag
        tally.check(frame[:-4] == body, where + ": frame body")
        fcs = zlib.crc32(body).to_bytes(4, "little")
        tally.check(frame[-4:] == fcs, where + ": FCS-32")
        tally.check(zlib.crc32(frame) ^ 0xFFFFFFFF == 0xDEBB20E3, where + ": FCS residue")
        lengths.append(len(plain))
        print(f"kex: sample {number}, {len(plain)} bytes, {len(wire)} on the wire, tag {tag.hex()}")
    tally.check(sorted(lengths) == [1, 15, 16, 17, 255, 256], f"channel lengths {lengths}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("vectors", type=pathlib.Path)
    args = parser.parse_args()

    tally = Tally()
    rso = check_rs(tally, args.vectors / "rs_vectors.txt")
    check_gcm(tally, args.vectors / "gcm_vectors.txt")
    check_tx(tally, args.vectors / "tx_frames.bin", rso)
    check_kex(tally, args.vectors / "kex_vectors.txt")

    print(f"{tally.passed} passed, {tally.failed} failed")
    if tally.failed or not tally.passed:
        return 1
    print("KD-PASS python cross-checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
