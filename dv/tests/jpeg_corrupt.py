#!/usr/bin/env python3
import random
import sys


def picture_layout(data):
    pos = 2
    width = height = interval = 0
    factors = []
    while True:
        if data[pos] != 0xFF:
            raise SystemExit("marker expected at byte %d" % pos)
        marker = data[pos + 1]
        if marker == 0xFF:
            pos += 1
            continue
        length = (data[pos + 2] << 8) | data[pos + 3]
        body = pos + 4
        if marker == 0xC0:
            height = (data[body + 1] << 8) | data[body + 2]
            width = (data[body + 3] << 8) | data[body + 4]
            for c in range(data[body + 5]):
                hv = data[body + 7 + 3 * c]
                factors.append((hv >> 4, hv & 15))
        elif marker == 0xDD:
            interval = (data[body] << 8) | data[body + 1]
        elif marker == 0xDA:
            start = pos + 2 + length
            break
        pos += 2 + length
    hmax = max(h for h, _ in factors) if len(factors) > 1 else 1
    vmax = max(v for _, v in factors) if len(factors) > 1 else 1
    columns = -(-width // (8 * hmax))
    rows = -(-height // (8 * vmax))
    markers = []
    pos = start
    while pos + 1 < len(data):
        if data[pos] == 0xFF and data[pos + 1] not in (0x00, 0xFF):
            markers.append((pos, data[pos + 1]))
            if not 0xD0 <= data[pos + 1] <= 0xD7:
                break
            pos += 2
        else:
            pos += 1
    return start, columns * rows, interval, markers


def scan_setup(data):
    # Huffman codes, and per MCU block the DC and AC code of its component
    pos = 2
    codes = {}
    factors = {}
    blocks = []
    while True:
        marker = data[pos + 1]
        if marker == 0xFF:
            pos += 1
            continue
        length = (data[pos + 2] << 8) | data[pos + 3]
        body = pos + 4
        if marker == 0xC4:
            at = body
            while at < pos + 2 + length:
                counts = data[at + 1:at + 17]
                values = data[at + 17:at + 17 + sum(counts)]
                table = {}
                code = index = 0
                for size in range(1, 17):
                    for _ in range(counts[size - 1]):
                        table[(size, code)] = values[index]
                        code += 1
                        index += 1
                    code <<= 1
                codes[data[at]] = table
                at += 17 + len(values)
        elif marker == 0xC0:
            for c in range(data[body + 5]):
                hv = data[body + 7 + 3 * c]
                factors[data[body + 6 + 3 * c]] = (hv >> 4) * (hv & 15)
        elif marker == 0xDA:
            count = data[body]
            for c in range(count):
                selector = data[body + 2 + 2 * c]
                dc, ac = codes[selector >> 4], codes[0x10 | (selector & 15)]
                blocks += [(dc, ac)] * (factors[data[body + 1 + 2 * c]] if count > 1 else 1)
            return blocks
        pos += 2 + length


def mcu_ends(data, first, last, blocks, count):
    # bit position after each of the first count MCUs of the data from first to last,
    # with stuffing removed, and the stored offset of every kept byte
    kept = []
    where = []
    pos = first
    while pos < last:
        if data[pos] == 0xFF and data[pos + 1] != 0x00:
            raise SystemExit("marker FF%02X inside the data of the interval" % data[pos + 1])
        kept.append(data[pos])
        where.append(pos)
        pos += 2 if data[pos] == 0xFF else 1
    bit = 0

    def read(size):
        nonlocal bit
        value = 0
        for _ in range(size):
            byte = kept[bit >> 3] if bit >> 3 < len(kept) else 0
            value = (value << 1) | ((byte >> (7 - (bit & 7))) & 1)
            bit += 1
        return value

    def symbol(table):
        code = 0
        for size in range(1, 17):
            code = (code << 1) | read(1)
            if (size, code) in table:
                return table[(size, code)]
        raise SystemExit("invalid Huffman code at bit %d" % bit)

    ends = []
    for _ in range(count):
        for dc, ac in blocks:
            read(symbol(dc))
            k = 1
            while k < 64:
                rs = symbol(ac)
                if rs == 0:
                    break
                k += (rs >> 4) + 1 if rs & 15 else 16
                read(rs & 15)
        ends.append(bit)
    if bit > 8 * len(kept):
        raise SystemExit("the MCUs run past the data")
    return ends, where


def insert_marker(data, extra, start, total, interval, damaged, intervals, first, last, rng):
    # A marker, or a run of FF bytes before 00, at a byte boundary inside the data of one
    # interval, never beside a stuffed FF or a marker. The data ends at its first FF, so the MCU
    # whose data reaches the boundary fails and, with restart intervals, the RSTn that ends the
    # interval resumes decoding after it.
    count = min(interval, total - damaged * interval) if interval else total
    ends, where = mcu_ends(data, first, last, scan_setup(data), count)
    while True:
        kept = rng.randrange(1, len(where) - 1)
        pos = where[kept]
        if 0xFF not in data[pos - 2:pos + 1] and 8 * kept < ends[-1]:
            break
    failing = next(m for m, end in enumerate(ends) if end > 8 * kept)
    mcu = damaged * interval + failing
    last_mcu = total if damaged == intervals - 1 else (damaged + 1) * interval
    data[pos:pos] = extra
    expect = ["--status", "concealed", "--concealed", "%d" % (last_mcu - mcu)]
    if interval:
        expect += ["--damaged", "%d" % damaged]
    return expect, "bytes %s at byte %d of the scan, kept bit %d, MCU %d fails" % (
        bytes(extra).hex(), pos - start, 8 * kept, mcu)


def insert_fill(data, markers, most, rng):
    # one to most fill bytes in front of every RSTn and of EOI, the last marker first so that
    # the positions before it stay valid
    counts = []
    for pos, code in reversed(markers):
        if not (0xD0 <= code <= 0xD7 or code == 0xD9):
            raise SystemExit("marker FF%02X inside the scan" % code)
        count = rng.randint(1, most)
        data[pos:pos] = b"\xff" * count
        counts.append("%d before FF%02X" % (count, code))
    return "fill bytes " + ", ".join(reversed(counts))


def insert_tail(data, extra, start, total, interval, damaged, first, last):
    # Extra bytes between the last MCU of a complete interval and the marker that ends it. The
    # interval's own MCUs must end before them, so the search after the interval passes over them
    # to the correct RSTn, and after the last interval they lie beyond the data that is read.
    count = min(interval, total - damaged * interval)
    ends, where = mcu_ends(data, first, last, scan_setup(data), count)
    data[last:last] = extra
    return "bytes %s at byte %d of the scan, after MCU %d of interval %d, which ends at bit %d of %d" % (
        bytes(extra).hex(), last - start, damaged * interval + count - 1, damaged, ends[-1], 8 * len(where))


def shorten(data, start, total, interval, damaged, intervals, first, last, rng, anywhere):
    # The end of one interval's data is removed and the marker after it kept, so the first MCU
    # whose data reaches the cut fails at that marker, and an RSTn there resumes decoding in the
    # next interval. The cut lies in front of a data byte, never between FF and its stuffed 00,
    # and falls in the data of the interval's last three MCUs unless anywhere is set.
    count = min(interval, total - damaged * interval) if interval else total
    ends, where = mcu_ends(data, first, last, scan_setup(data), count)
    lowest = max(1, ends[-4] // 8) if count > 3 and not anywhere else 1
    cuts = [kept for kept in range(lowest, len(where)) if 8 * kept < ends[-1]]
    if not cuts:
        raise SystemExit("no byte of interval %d can be cut" % damaged)
    kept = rng.choice(cuts)
    pos = where[kept]
    failing = next(m for m, end in enumerate(ends) if end > 8 * kept)
    mcu = damaged * interval + failing
    last_mcu = total if damaged == intervals - 1 else (damaged + 1) * interval
    del data[pos:last]
    expect = ["--status", "concealed", "--concealed", "%d" % (last_mcu - mcu)]
    if interval:
        expect += ["--damaged", "%d" % damaged]
    return expect, "bytes %d to %d of the scan removed, %d bits of the interval kept, MCU %d fails" % (
        pos - start, last - start - 1, 8 * kept, mcu)


def main():
    if len(sys.argv) < 5:
        raise SystemExit("usage: jpeg_corrupt.py IN OUT flip|bad-code|drop-rst|wrong-rst|late-rst|eoi|truncate|"
                         "marker-XX|ffrun-N|fill-N|tail-data|tail-marker-XX|short|cut-eoi INTERVAL [SEED]")
    source, target, operation, damaged = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    rng = random.Random(int(sys.argv[5]) if len(sys.argv) > 5 else 1)
    data = bytearray(open(source, "rb").read())
    start, total, interval, markers = picture_layout(data)
    rst = [pos for pos, marker in markers if 0xD0 <= marker <= 0xD7]
    if interval == 0:
        if operation not in ("truncate", "short", "cut-eoi") and \
                not operation.startswith(("marker-", "ffrun-", "fill-")):
            raise SystemExit("%s needs a picture with restart intervals" % operation)
        intervals, first, last = 1, start, markers[-1][0] if markers else len(data)
    else:
        intervals = -(-total // interval)
        if len(rst) != intervals - 1:
            raise SystemExit("%d RST markers for %d intervals" % (len(rst), intervals))
        if not 0 <= damaged < intervals:
            raise SystemExit("interval %d outside the picture's %d" % (damaged, intervals))
        first = start if damaged == 0 else rst[damaged - 1] + 2
        last = rst[damaged] if damaged < len(rst) else markers[-1][0]

    def size(k):
        return min(interval, total - k * interval)

    after = total - (damaged + 1) * interval if interval else 0
    expect = []
    if operation in ("drop-rst", "wrong-rst"):
        if damaged + 1 >= intervals:
            raise SystemExit("no interval follows interval %d" % damaged)
        pos = rst[damaged]
        if operation == "drop-rst":
            del data[pos:pos + 2]
            # the interval after the marker is discarded up to the RST marker that ends it
            n = size(damaged + 1)
            expect = ["--status", "concealed", "--concealed", "%d" % n, "--damaged", "%d" % (damaged + 1)]
        else:
            ahead = rng.randrange(7)
            data[pos + 1] = 0xD0 + (damaged + 1 + ahead) % 8
            # The wrong marker starts interval damaged + 2 + ahead, which decodes the data of
            # interval damaged + 1. Its own marker then starts interval damaged + 10, so the
            # rest of the picture is decoded eight intervals early.
            if damaged + 10 >= intervals:
                raise SystemExit("wrong-rst needs nine intervals after interval %d" % damaged)
            resumed = damaged + 2 + ahead
            n = sum(size(k) for k in range(damaged + 1, damaged + 10) if k != resumed)
            expect = ["--status", "concealed", "--concealed", "%d" % n,
                      "--damaged", "%d:%d" % (damaged + 1, intervals - 1)]
    elif operation == "late-rst":
        # RSTn at the end of interval damaged names an interval after the last, which conceals
        # the rest of the picture although a correct RSTn follows
        ahead = intervals - 1 - damaged
        if not 2 <= ahead <= 7:
            raise SystemExit("late-rst needs two to seven intervals after interval %d" % damaged)
        pos = rst[damaged]
        data[pos + 1] = 0xD0 + (damaged + rng.randrange(ahead, 8)) % 8
        expect = ["--status", "concealed", "--concealed", "%d" % after,
                  "--damaged", "%d:%d" % (damaged + 1, intervals - 1)]
    elif operation.startswith("marker-"):
        code = int(operation[len("marker-"):], 16)
        if interval == 0 and damaged != 0:
            raise SystemExit("a picture without restart intervals has interval 0 only")
        if code in (0x00, 0xD8, 0xD9, 0xFF) or 0xD0 <= code <= 0xD7:
            raise SystemExit("marker-XX wants a marker other than SOI, EOI and RSTn")
        expect, note = insert_marker(data, bytes([0xFF, code]), start, total, interval, damaged, intervals,
                                     first, last, rng)
        print(note, file=sys.stderr)
    elif operation.startswith("ffrun-"):
        # two or more FF bytes before 00, which clause F.2.2.5 reads as a marker
        run = int(operation[len("ffrun-"):])
        if run < 2:
            raise SystemExit("ffrun-N wants two or more FF bytes")
        if interval == 0 and damaged != 0:
            raise SystemExit("a picture without restart intervals has interval 0 only")
        expect, note = insert_marker(data, bytes([0xFF] * run + [0x00]), start, total, interval, damaged,
                                     intervals, first, last, rng)
        print(note, file=sys.stderr)
    elif operation.startswith("fill-"):
        if damaged != 0:
            raise SystemExit("fill-N takes interval 0")
        print(insert_fill(data, markers, int(operation[len("fill-"):]), rng), file=sys.stderr)
        # legal fill bytes damage nothing, so every MCU is compared with the clean picture
        expect = ["--status", "ok", "--concealed", "0", "--damaged", "%d" % intervals]
    elif operation == "tail-data" or operation.startswith("tail-marker-"):
        if operation == "tail-data":
            extra = bytes(rng.randrange(0xFF) for _ in range(rng.randrange(1, 5)))
        else:
            code = int(operation[len("tail-marker-"):], 16)
            if code in (0x00, 0xD8, 0xD9, 0xFF) or 0xD0 <= code <= 0xD7:
                raise SystemExit("tail-marker-XX wants a marker other than SOI, EOI and RSTn")
            extra = bytes([0xFF, code])
        print(insert_tail(data, extra, start, total, interval, damaged, first, last), file=sys.stderr)
        # no MCU is damaged, and the interval number one past the last compares every MCU with
        # the clean picture
        expect = ["--status", "ok", "--concealed", "0", "--damaged", "%d" % intervals]
    elif operation == "eoi":
        if damaged + 1 >= intervals:
            raise SystemExit("no interval follows interval %d" % damaged)
        pos = rst[damaged]
        del data[pos:]
        data += b"\xff\xd9"
        expect = ["--status", "concealed", "--concealed", "%d" % after,
                  "--damaged", "%d:%d" % (damaged + 1, intervals - 1)]
    elif operation == "short":
        # the last MCUs of the interval reach the RSTn or EOI after it early
        if interval == 0 and damaged != 0:
            raise SystemExit("a picture without restart intervals has interval 0 only")
        expect, note = shorten(data, start, total, interval, damaged, intervals, first, last, rng, False)
        print(note, file=sys.stderr)
    elif operation == "cut-eoi":
        # the data is cut anywhere in the picture and EOI follows the cut
        if interval:
            raise SystemExit("cut-eoi wants a picture without restart intervals")
        if not markers or markers[-1][1] != 0xD9:
            raise SystemExit("cut-eoi wants a picture that ends with EOI")
        del data[last + 2:]
        expect, note = shorten(data, start, total, interval, damaged, intervals, first, last, rng, True)
        print(note, file=sys.stderr)
    elif operation == "truncate":
        # never right after an FF, which would leave half a marker
        while True:
            cut = rng.randrange(first + 1, last)
            if data[cut - 1] != 0xFF:
                break
        del data[cut:]
        lo = max(after, 1) if interval == 0 else after
        hi = total - damaged * interval if interval else total
        expect = ["--status", "concealed", "--concealed", "%d:%d" % (lo, hi)]
        if interval and damaged > 0:
            expect += ["--damaged", "%d:%d" % (damaged, intervals - 1)]
    elif operation == "bad-code":
        # five stuffed FF bytes give 40 one bits, longer than any code, which are all reserved
        while True:
            pos = rng.randrange(first + 1, last - 12)
            if 0xFF not in (data[pos - 1], data[pos + 9]):
                break
        data[pos:pos + 10] = b"\xff\x00" * 5
        expect = ["--status", "concealed", "--concealed", "1:%d" % size(damaged), "--damaged", "%d" % damaged]
    elif operation == "flip":
        # neither the byte nor its neighbours may become or stop being part of a marker
        while True:
            pos = rng.randrange(first + 1, last - 1)
            bit = 1 << rng.randrange(8)
            if 0xFF not in (data[pos - 1], data[pos], data[pos] ^ bit):
                break
        data[pos] ^= bit
        expect = ["--concealed", "0:%d" % size(damaged), "--damaged", "%d" % damaged]
    else:
        raise SystemExit("unknown operation " + operation)
    open(target, "wb").write(data)
    print(" ".join(expect + ["--clean", source] if "--damaged" in expect else expect))


if __name__ == "__main__":
    main()
