#!/usr/bin/env python3
import math
import random
import sys

# default Huffman tables of ITU-T T.81 Annex K.3 (Tables K.3 to K.6)
DC_LUMA = ([0, 1, 5, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0], bytes(range(12)))
DC_CHROMA = ([0, 3, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0], bytes(range(12)))
AC_LUMA = ([0, 2, 1, 3, 3, 2, 4, 3, 5, 5, 4, 4, 0, 0, 1, 0x7D], bytes.fromhex(
    "01020300041105122131410613516107227114328191a1082342b1c11552d1f0"
    "2433627282090a161718191a25262728292a3435363738393a43444546474849"
    "4a535455565758595a636465666768696a737475767778797a83848586878889"
    "8a92939495969798999aa2a3a4a5a6a7a8a9aab2b3b4b5b6b7b8b9bac2c3c4c5"
    "c6c7c8c9cad2d3d4d5d6d7d8d9dae1e2e3e4e5e6e7e8e9eaf1f2f3f4f5f6f7f8"
    "f9fa"))
AC_CHROMA = ([0, 2, 1, 2, 4, 4, 3, 4, 7, 5, 4, 4, 0, 1, 2, 0x77], bytes.fromhex(
    "000102031104052131061241510761711322328108144291a1b1c109233352f0"
    "156272d10a162434e125f11718191a262728292a35363738393a434445464748"
    "494a535455565758595a636465666768696a737475767778797a828384858687"
    "88898a92939495969798999aa2a3a4a5a6a7a8a9aab2b3b4b5b6b7b8b9bac2c3"
    "c4c5c6c7c8c9cad2d3d4d5d6d7d8d9dae2e3e4e5e6e7e8e9eaf2f3f4f5f6f7f8"
    "f9fa"))


def code_table(table):
    counts, values = table
    codes = {}
    code = index = 0
    for length in range(1, 17):
        for _ in range(counts[length - 1]):
            codes[values[index]] = (length, code)
            code += 1
            index += 1
        code <<= 1
    return codes


class BitWriter:
    def __init__(self):
        self.data = bytearray()
        self.value = 0
        self.bits = 0

    def put(self, length, value):
        for shift in range(length - 1, -1, -1):
            self.value = (self.value << 1) | ((value >> shift) & 1)
            self.bits += 1
            if self.bits == 8:
                self.data.append(self.value)
                if self.value == 0xFF:
                    self.data.append(0x00)
                self.value = self.bits = 0

    def flush(self):
        while self.bits:
            self.put(1, 1)


def category(value):
    return abs(value).bit_length()


def magnitude(value, size):
    return value if value >= 0 else value + (1 << size) - 1


def encode_block(writer, levels, previous, dc_codes, ac_codes):
    diff = levels[0] - previous
    size = category(diff)
    writer.put(*dc_codes[size])
    writer.put(size, magnitude(diff, size))
    run = 0
    for k in range(1, 64):
        if levels[k] == 0:
            run += 1
            continue
        while run > 15:
            writer.put(*ac_codes[0xF0])
            run -= 16
        size = category(levels[k])
        writer.put(*ac_codes[(run << 4) | size])
        writer.put(size, magnitude(levels[k], size))
        run = 0
    if run:
        writer.put(*ac_codes[0x00])


def segment(marker, body):
    return bytes([0xFF, marker, (len(body) + 2) >> 8, (len(body) + 2) & 0xFF]) + body


def main():
    if len(sys.argv) != 5:
        raise SystemExit("usage: jpeg_write.py OUT WIDTHxHEIGHT gray|420 SEED")
    target, size, sampling, seed = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    width, height = (int(x) for x in size.split("x"))
    if sampling not in ("gray", "420"):
        raise SystemExit("sampling must be gray or 420")
    rng = random.Random(seed)
    factor = 2 if sampling == "420" else 1
    columns = -(-width // (8 * factor))
    rows = -(-height // (8 * factor))

    # quantisation tables in zig-zag order
    quant = [bytes([8] + [6 + k // 4 for k in range(1, 64)]), bytes([10] + [8 + k // 3 for k in range(1, 64)])]

    # components: id, sampling factors, quantisation table, Huffman tables
    components = [(1, factor, 0, code_table(DC_LUMA), code_table(AC_LUMA))]
    if sampling == "420":
        chroma = (code_table(DC_CHROMA), code_table(AC_CHROMA))
        components += [(2, 1, 1) + chroma, (3, 1, 1) + chroma]

    # levels in zig-zag order, a slow DC pattern with a few AC levels that fade with frequency
    def levels(component, x, y):
        block = [0] * 64
        block[0] = int(round(30 * math.sin(0.4 * x + 0.9 * component) * math.cos(0.3 * y)))
        for k in range(1, 64):
            if rng.random() < 0.35 * math.exp(-k / 12.0):
                block[k] = rng.choice((-4, -3, -2, -1, 1, 2, 3, 4))
        return block

    # The first block has DC 0 and levels -1 at zig-zag 1 and 2, whose codes are all zero bits
    # in Table K.5, so the scan starts with a 00 byte that follows no FF.
    writer = BitWriter()
    previous = [0] * len(components)
    first = True
    for row in range(rows):
        for column in range(columns):
            for index, (_, blocks, _, dc_codes, ac_codes) in enumerate(components):
                for b in range(blocks * blocks):
                    x, y = column * blocks + b % blocks, row * blocks + b // blocks
                    block = levels(index, x, y)
                    if first:
                        block = [0, -1, -1] + [0] * 61
                        first = False
                    encode_block(writer, block, previous[index], dc_codes, ac_codes)
                    previous[index] = block[0]
    writer.flush()
    if writer.data[0] != 0x00:
        raise SystemExit("the scan starts with %02X, not 00" % writer.data[0])

    # headers
    out = bytearray(b"\xff\xd8")
    out += segment(0xE0, b"JFIF\x00\x01\x01\x00\x00\x01\x00\x01\x00\x00")
    for index in range(2 if sampling == "420" else 1):
        out += segment(0xDB, bytes([index]) + quant[index])
    frame = bytes([8, height >> 8, height & 0xFF, width >> 8, width & 0xFF, len(components)])
    for ident, blocks, table, _, _ in components:
        frame += bytes([ident, (blocks << 4) | blocks, table])
    out += segment(0xC0, frame)
    tables = [(0x00, DC_LUMA), (0x10, AC_LUMA)]
    if sampling == "420":
        tables += [(0x01, DC_CHROMA), (0x11, AC_CHROMA)]
    for selector, (counts, values) in tables:
        out += segment(0xC4, bytes([selector] + counts) + values)
    scan = bytes([len(components)])
    for index, (ident, _, _, _, _) in enumerate(components):
        scan += bytes([ident, 0x00 if index == 0 else 0x11])
    out += segment(0xDA, scan + bytes([0, 63, 0]))
    out += writer.data + b"\xff\xd9"
    open(target, "wb").write(out)


if __name__ == "__main__":
    main()
