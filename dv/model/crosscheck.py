#!/usr/bin/env python3
"""NumPy cross-check of the Espanola-SNN reference model."""

import argparse
import os
import struct
import subprocess
import sys
import tempfile

import numpy as np

BEAT = 16
LANES = 16
PAGE = 4096
MAGIC = b"ESNIMG01"


def ceil_div(value, divisor):
    return -(-value // divisor)


def out_size(size, kernel, stride, pad):
    return ((size + 2 * pad - kernel) >> (stride - 1)) + 1


def packet_bound(width, code_width):
    return 1 + ceil_div(16 * width * code_width, 128)


def fill_bytes(addr, length):
    """The model's pattern for bytes never written"""
    addrs = np.arange(addr, addr + length, dtype=np.uint64)
    value = ((addrs >> np.uint64(2)) * np.uint64(0x9E3779B1)) & np.uint64(0xFFFFFFFF)
    value ^= value >> np.uint64(15)
    return (((value >> np.uint64(8)) ^ ((addrs & np.uint64(3)) * np.uint64(0x5B))) & np.uint64(0xFF)).astype(np.uint8).tobytes()


class Memory:
    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {key: bytearray(value) for key, value in self.pages.items()}
        return other

    def write(self, addr, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            page, offset = divmod(addr + position, PAGE)
            chunk = min(PAGE - offset, len(data) - position)
            if chunk == PAGE:
                self.pages[page] = bytearray(data[position:position + chunk])
            else:
                if page not in self.pages:
                    self.pages[page] = bytearray(fill_bytes(page * PAGE, PAGE))
                self.pages[page][offset:offset + chunk] = data[position:position + chunk]
            position += chunk

    def read(self, addr, length):
        result = bytearray()
        while length > 0:
            page, offset = divmod(addr, PAGE)
            chunk = min(PAGE - offset, length)
            if page in self.pages:
                result += self.pages[page][offset:offset + chunk]
            else:
                result += fill_bytes(addr, chunk)
            addr += chunk
            length -= chunk
        return bytes(result)

    def u32(self, addr):
        return struct.unpack("<I", self.read(addr, 4))[0]

    def save(self, path, chain_base):
        with open(path, "wb") as handle:
            handle.write(MAGIC + struct.pack("<II", chain_base, len(self.pages)))
            for page in sorted(self.pages):
                handle.write(struct.pack("<II", page * PAGE, PAGE))
                handle.write(self.pages[page])

    @staticmethod
    def load(path):
        memory = Memory()
        with open(path, "rb") as handle:
            blob = handle.read()
        if blob[:8] != MAGIC:
            raise ValueError("not an image file: " + path)
        chain_base, segments = struct.unpack_from("<II", blob, 8)
        position = 16
        for _ in range(segments):
            addr, length = struct.unpack_from("<II", blob, position)
            position += 8
            memory.write(addr, blob[position:position + length])
            position += length
        return memory, chain_base


# Neuron saturation, in the order of the model's saturated_* counts

SATURATION_KINDS = ("current_high", "current_low", "membrane_high", "membrane_low", "current_decides")


def count_saturations(counts, decayed, current, keep):
    """Add the retained updates of each saturation kind. The last kind is a current whose clamp
    changes the membrane, against the clamp of the exact sum."""
    total = decayed + np.clip(current, -32768, 32767)
    exact = np.clip(decayed + current, -32768, 32767)
    hits = (current > 32767, current < -32768, total > 32767, total < -32768,
            np.clip(total, -32768, 32767) != exact)
    for kind, hit in zip(SATURATION_KINDS, hits):
        counts[kind] += int((hit & keep).sum())


# Gap code

def encode_channel(columns, code_width, trailing_ext=0):
    ext = (1 << code_width) - 1
    codes = []
    position = 0
    for column in columns:
        gap = column - position
        codes += [ext] * (gap // ext)
        codes.append(gap % ext)
        position = column + 1
    return codes + [ext] * trailing_ext


def encode_packet(channel_codes, code_width):
    counts = [len(codes) for codes in channel_codes] + [0] * (LANES - len(channel_codes))
    value = 0
    bit = 0
    for codes in channel_codes:
        for code in codes:
            value |= code << bit
            bit += code_width
    data_beats = ceil_div(bit, 128)
    return bytes(counts) + value.to_bytes(data_beats * BEAT, "little")


def encode_region(spikes, code_width):
    """Directory and packets of one region from spikes [16, rows, width]"""
    rows = spikes.shape[1]
    dir_beats = ceil_div(rows, 4)
    directory = bytearray(dir_beats * BEAT)
    packets = bytearray()
    offset = dir_beats
    for row in range(rows):
        codes = [encode_channel(np.flatnonzero(spikes[lane, row]).tolist(), code_width) for lane in range(LANES)]
        packet = encode_packet(codes, code_width)
        length = len(packet) // BEAT
        struct.pack_into("<I", directory, 4 * row, offset | length << 24)
        packets += packet
        offset += length
    return bytes(directory) + bytes(packets)


def decode_codes(codes, code_width, width):
    """Columns of one channel row, and whether a spike fell at or past the width"""
    ext = (1 << code_width) - 1
    position = 0
    columns = []
    for code in codes:
        if code == ext:
            position += ext
            continue
        column = position + code
        if column >= width:
            return columns, True
        columns.append(column)
        position = column + 1
    return columns, False


def load_window(memory, region, first, last, height, width, code_width):
    """Rows first..last of one input region, checked as the block loads them"""
    dir_beats = ceil_div(height, 4)
    bound = packet_bound(width, code_width)
    region_beats = dir_beats + height * bound
    maps = np.zeros((LANES, last - first + 1, width), dtype=bool)
    residual = np.zeros((LANES, last - first + 1), dtype=bool)
    malformed = 0
    spanned = 0
    stream = False
    previous_end = 0
    previous_header_bad = False
    ext_mask = (1 << code_width) - 1
    for row in range(first, last + 1):
        entry = memory.u32(region + 4 * row)
        offset, length = entry & 0xFFFFFF, entry >> 24
        placed = 0 < length <= bound and offset >= dir_beats and offset + length <= region_beats
        ok = placed and offset >= previous_end
        if placed and not ok and previous_header_bad:
            spanned += 1
        if ok:
            previous_end = offset + length
            counts = memory.read(region + offset * BEAT, LANES)
            total = sum(counts)
            ok = max(counts) <= width and 1 + ceil_div(total * code_width, 128) <= length
            previous_header_bad = not ok
        if not ok:
            malformed += 1
            stream = True
            continue
        data_beats = ceil_div(total * code_width, 128)
        value = int.from_bytes(memory.read(region + (offset + 1) * BEAT, data_beats * BEAT), "little")
        bit = 0
        for lane in range(LANES):
            codes = [(value >> (bit + index * code_width)) & ext_mask for index in range(counts[lane])]
            bit += counts[lane] * code_width
            columns, overflow = decode_codes(codes, code_width, width)
            residual[lane, row - first] = overflow
            maps[lane, row - first, columns] = True
    return maps, residual, malformed, spanned, stream


def decode_region_strict(memory, region, rows, width, code_width):
    """Decode an output region and check that it is laid out as the encoder must write it"""
    dir_beats = ceil_div(rows, 4)
    spikes = np.zeros((LANES, rows, width), dtype=bool)
    problems = []
    expected_offset = dir_beats
    ext_mask = (1 << code_width) - 1
    for row in range(rows):
        entry = memory.u32(region + 4 * row)
        offset, length = entry & 0xFFFFFF, entry >> 24
        if offset != expected_offset:
            problems.append("row %d at beat %d, expected %d" % (row, offset, expected_offset))
        counts = memory.read(region + offset * BEAT, LANES)
        needed = 1 + ceil_div(sum(counts) * code_width, 128)
        if needed != length:
            problems.append("row %d length %d, needs %d" % (row, length, needed))
        value = int.from_bytes(memory.read(region + (offset + 1) * BEAT, (length - 1) * BEAT), "little")
        bit = 0
        for lane in range(LANES):
            codes = [(value >> (bit + index * code_width)) & ext_mask for index in range(counts[lane])]
            bit += counts[lane] * code_width
            columns, overflow = decode_codes(codes, code_width, width)
            if overflow or (codes and codes[-1] == ext_mask):
                problems.append("row %d lane %d has a stray EXT or column" % (row, lane))
            spikes[lane, row, columns] = True
        if value >> bit:
            problems.append("row %d padding is not zero" % row)
        expected_offset = offset + length
    return spikes, problems


# Descriptor

FIELDS = ["in_base", "in_t_stride", "in_ib_stride", "out_base", "out_t_stride", "out_ob_stride",
          "weight_base", "mask_base", "mask_ob_stride", "rowptr_base", "membrane_base",
          "membrane_ob_stride", "count_base", "next"]


def pack_descriptor(layer):
    words = [0] * 32
    words[0] = layer["h"] | layer["w"] << 8 | layer["cin"] << 16
    words[1] = layer["cout"] | layer["k"] << 10 | layer["s"] << 14 | layer["p"] << 16 | layer["t"] << 19
    words[2] = layer["wi"] | layer["wo"] << 4 | layer["leak"] << 8 | layer["thr"] << 16
    words[3] = layer["sub"] | layer["mem"] << 1 | layer["cls"] << 2 | layer["last"] << 3
    for index, name in enumerate(FIELDS):
        words[4 + index] = layer[name]
    return struct.pack("<32I", *words)


def unpack_descriptor(memory, addr):
    words = struct.unpack("<18I", memory.read(addr, 72))
    layer = {
        "h": words[0] & 0xFF, "w": (words[0] >> 8) & 0xFF, "cin": (words[0] >> 16) & 0x3FF,
        "cout": words[1] & 0x3FF, "k": (words[1] >> 10) & 0xF, "s": (words[1] >> 14) & 3,
        "p": (words[1] >> 16) & 7, "t": (words[1] >> 19) & 0x3F,
        "wi": words[2] & 0xF, "wo": (words[2] >> 4) & 0xF, "leak": (words[2] >> 8) & 0xFF,
        "thr": words[2] >> 16, "sub": words[3] & 1, "mem": (words[3] >> 1) & 1,
        "cls": (words[3] >> 2) & 1, "last": (words[3] >> 3) & 1,
    }
    for index, name in enumerate(FIELDS):
        layer[name] = words[4 + index]
    return layer


# Layer evaluation from memory

def parse_layer(memory, layer):
    height_out = out_size(layer["h"], layer["k"], layer["s"], layer["p"])
    width_out = out_size(layer["w"], layer["k"], layer["s"], layer["p"])
    in_blocks, out_blocks = ceil_div(layer["cin"], LANES), ceil_div(layer["cout"], LANES)
    kernel = layer["k"]

    tables = []
    for block in range(out_blocks):
        base = layer["rowptr_base"] + block * 16 * ceil_div(height_out + 1, 4)
        table = [memory.u32(base + 4 * row) for row in range(height_out + 1)]
        for row in range(height_out):
            if table[row + 1] < table[row] or table[row + 1] - table[row] > width_out:
                return None
        tables.append(table)

    lanes = np.zeros((out_blocks, height_out, width_out), dtype=np.int64)
    has_entry = np.zeros((out_blocks, height_out, width_out), dtype=bool)
    ordinals = []
    for block, table in enumerate(tables):
        valid = (1 << min(LANES, layer["cout"] - block * LANES)) - 1
        block_ordinals = []
        for row in range(height_out):
            for ordinal in range(table[row], table[row + 1]):
                entry = memory.u32(layer["mask_base"] + block * layer["mask_ob_stride"] + 4 * ordinal)
                column = entry & 0x7F
                lanes[block, row, column] = (entry >> 16) & valid
                has_entry[block, row, column] = True
                block_ordinals.append((ordinal, row, column))
        ordinals.append(block_ordinals)

    weights = np.zeros((out_blocks * LANES, in_blocks * LANES, kernel, kernel), dtype=np.int64)
    present = {}
    for out_block in range(out_blocks):
        for in_block in range(in_blocks):
            for kernel_pos in range(kernel * kernel):
                base = layer["weight_base"] + ((out_block * in_blocks + in_block) * kernel * kernel
                                               + kernel_pos) * 144
                header = memory.u32(base)
                channels = []
                for column in range(8):
                    field = (header >> (6 * (column >> 1) + 3 * (column & 1))) & 7
                    channel = in_block * LANES + 4 * (column >> 1) + (field & 3)
                    if not field & 4 or channel >= layer["cin"]:
                        continue
                    values = np.frombuffer(memory.read(base + BEAT * (1 + column), LANES), dtype=np.int8)
                    weights[out_block * LANES:(out_block + 1) * LANES, channel,
                            kernel_pos // kernel, kernel_pos % kernel] = values
                    channels.append(channel - in_block * LANES)
                present[out_block, in_block, kernel_pos] = channels
    return dict(tables=tables, lanes=lanes, has_entry=has_entry, ordinals=ordinals, weights=weights,
                present=present, height_out=height_out, width_out=width_out, in_blocks=in_blocks,
                out_blocks=out_blocks)


def tiles(layer, parsed, blocks):
    height_out = parsed["height_out"]
    stride, pad, kernel = layer["s"], layer["p"], layer["k"]

    def window(first, end):
        low = max(0, first * stride - pad)
        high = min(layer["h"] - 1, (end - 1) * stride - pad + kernel - 1)
        return low, high

    def fits(first, end):
        low, high = window(first, end)
        entries_ok = all(parsed["tables"][block][end] - parsed["tables"][block][first] <= 256 for block in blocks)
        return end - first <= 32 and entries_ok and (high - low + 1) * layer["w"] <= 2048

    first = 0
    while first < height_out:
        end = first + 1
        while end < height_out and fits(first, end + 1):
            end += 1
        yield first, end, window(first, end)
        first = end


def evaluate_layer(memory, layer, counters):
    parsed = parse_layer(memory, layer)
    if parsed is None:
        return None
    height, width = layer["h"], layer["w"]
    stride, pad, kernel = layer["s"], layer["p"], layer["k"]
    height_out, width_out = parsed["height_out"], parsed["width_out"]
    in_blocks, out_blocks = parsed["in_blocks"], parsed["out_blocks"]
    lanes, has_entry = parsed["lanes"], parsed["has_entry"]
    retained = np.zeros((out_blocks * LANES, height_out, width_out), dtype=bool)
    for lane in range(LANES):
        retained[lane::LANES] = (lanes >> lane) & 1 == 1
    lane_count = np.zeros_like(lanes)
    for lane in range(LANES):
        lane_count += (lanes >> lane) & 1

    membrane = np.zeros((out_blocks * LANES, height_out, width_out), dtype=np.int64)
    spikes = np.zeros((layer["t"], out_blocks * LANES, height_out, width_out), dtype=bool)
    columns = np.arange(width)

    for first_block in range(0, out_blocks, 4):
        blocks = list(range(first_block, min(first_block + 4, out_blocks)))
        channels = slice(first_block * LANES, (blocks[-1] + 1) * LANES)
        for start, end, (low, high) in tiles(layer, parsed, blocks):
            active = [block for block in blocks if parsed["tables"][block][end] > parsed["tables"][block][start]]
            for t in range(layer["t"]):
                window = np.zeros((in_blocks * LANES, height, width), dtype=bool)
                for in_block in range(in_blocks):
                    region = layer["in_base"] + t * layer["in_t_stride"] + in_block * layer["in_ib_stride"]
                    maps, residual, malformed, spanned, stream = load_window(memory, region, low, high, height,
                                                                             width, layer["wi"])
                    counters["malformed"] += malformed
                    counters["spanned"] += spanned
                    counters["stream"] |= stream
                    window[in_block * LANES:(in_block + 1) * LANES, low:high + 1] = maps

                    for block in active:
                        for kernel_pos in range(kernel * kernel):
                            kernel_y, kernel_x = divmod(kernel_pos, kernel)
                            present = parsed["present"][block, in_block, kernel_pos]
                            if not present:
                                continue
                            aligned = columns + pad - kernel_x
                            in_range = (aligned >= 0) & (aligned % stride == 0) & \
                                ((aligned >> (stride - 1)) < width_out)
                            for row in range(start, end):
                                y = row * stride - pad + kernel_y
                                if not 0 <= y < height:
                                    continue
                                counters["stream"] |= bool(residual[present, y - low].any())
                                hits = maps[present, y - low] & in_range
                                events = hits.any(axis=0)
                                counters["events"] += int(events.sum())
                                xs = np.flatnonzero(events)
                                out_x = aligned[xs] >> (stride - 1)
                                counters["adds"] += int((hits[:, xs].sum(axis=0) * lane_count[block, row, out_x]).sum())

                padded = np.pad(window[:layer["cin"]], ((0, 0), (pad, pad), (pad, pad)))
                current = np.zeros((channels.stop - channels.start, end - start, width_out), dtype=np.int64)
                for kernel_y in range(kernel):
                    for kernel_x in range(kernel):
                        taps = padded[:, start * stride + kernel_y:(end - 1) * stride + kernel_y + 1:stride,
                                      kernel_x:kernel_x + stride * (width_out - 1) + 1:stride]
                        current += np.tensordot(parsed["weights"][channels, :layer["cin"], kernel_y, kernel_x],
                                                taps.astype(np.int64), axes=(1, 0))
                current = np.clip(current, -(1 << 23), (1 << 23) - 1)
                keep = retained[channels, start:end]
                before = membrane[channels, start:end] if t else np.zeros_like(current)
                decayed = np.floor_divide(before * layer["leak"], 256)
                count_saturations(counters["saturated"], decayed, current, keep)
                value = np.clip(decayed + np.clip(current, -32768, 32767), -32768, 32767)
                fired = (value >= layer["thr"]) & keep
                value = np.where(fired, value - layer["thr"] if layer["sub"] else 0, value)
                membrane[channels, start:end] = np.where(keep, value, 0)
                spikes[t, channels, start:end] = fired
    return dict(parsed=parsed, spikes=spikes, membrane=membrane)


def write_layer_outputs(memory, layer, result):
    parsed = result["parsed"]
    regions = {}
    for t in range(layer["t"]):
        for block in range(parsed["out_blocks"]):
            region = layer["out_base"] + t * layer["out_t_stride"] + block * layer["out_ob_stride"]
            data = encode_region(result["spikes"][t, block * LANES:(block + 1) * LANES], layer["wo"])
            memory.write(region, data)
            regions[t, block] = (region, data)
    membranes = {}
    if layer["mem"]:
        for block in range(parsed["out_blocks"]):
            base = layer["membrane_base"] + block * layer["membrane_ob_stride"]
            for ordinal, row, column in parsed["ordinals"][block]:
                values = result["membrane"][block * LANES:(block + 1) * LANES, row, column]
                data = struct.pack("<16h", *values.tolist())
                memory.write(base + 32 * ordinal, data)
                membranes[block, ordinal] = (base + 32 * ordinal, data)
    counts = None
    if layer["cls"]:
        totals = result["spikes"].sum(axis=(0, 2, 3))
        data = struct.pack("<%dI" % len(totals), *[min(int(value), 0xFFFFFFFF) for value in totals])
        memory.write(layer["count_base"], data)
        counts = (layer["count_base"], data)
    return regions, membranes, counts


def evaluate_chain(memory, chain_base):
    counters = dict(malformed=0, spanned=0, stream=False, events=0, adds=0,
                    saturated=dict.fromkeys(SATURATION_KINDS, 0))
    layers = []
    addr = chain_base
    while True:
        layer = unpack_descriptor(memory, addr)
        result = evaluate_layer(memory, layer, counters)
        if result is None:
            return layers, counters, addr
        outputs = write_layer_outputs(memory, layer, result)
        layers.append((layer, result, outputs))
        if layer["last"] or len(layers) > 64:
            return layers, counters, None
        addr = layer["next"]


# Random layers built in Python

class Builder:
    def __init__(self, rng, base):
        self.rng = rng
        self.cursor = base
        self.memory = Memory()

    def allocate(self, size):
        addr = self.cursor + BEAT * int(self.rng.integers(0, 9))
        self.cursor = addr + ceil_div(size, BEAT) * BEAT + 4 * BEAT
        return addr


def make_weights(rng, layer, builder, density):
    in_blocks, out_blocks = ceil_div(layer["cin"], LANES), ceil_div(layer["cout"], LANES)
    kernel = layer["k"]
    blocks = out_blocks * in_blocks * kernel * kernel
    dense = np.zeros((out_blocks * LANES, in_blocks * LANES, kernel, kernel), dtype=np.int64)
    data = bytearray()
    for index in range(blocks):
        out_block, rest = divmod(index, in_blocks * kernel * kernel)
        in_block, kernel_pos = divmod(rest, kernel * kernel)
        header = 0
        chosen = []
        for group in range(4):
            valid = [rng.random() < density for _ in range(2)]
            picks = sorted(rng.choice(4, size=2, replace=False).tolist())
            if not (valid[0] and valid[1]):
                picks = [picks[0], picks[0]]
            for slot in range(2):
                header |= ((4 if valid[slot] else 0) | picks[slot]) << (6 * group + 3 * slot)
                chosen.append((valid[slot], in_block * LANES + 4 * group + picks[slot]))
        block = bytearray(struct.pack("<I", header) + bytes(12))
        for valid, channel in chosen:
            values = rng.integers(layer["wmin"], layer["wmax"] + 1, size=LANES)
            if layer.get("alternate") and channel % LANES >= LANES // 2:
                values = -1 - values
            if not valid:
                values = rng.integers(-128, 128, size=LANES)
            block += values.astype(np.int8).tobytes()
            if valid and channel < layer["cin"]:
                dense[out_block * LANES:(out_block + 1) * LANES, channel,
                      kernel_pos // kernel, kernel_pos % kernel] = values
        data += block
    return bytes(data), dense


def make_masks(rng, layer, height_out, width_out, retain, position_retain, junk):
    out_blocks = ceil_div(layer["cout"], LANES)
    retained = np.zeros((out_blocks * LANES, height_out, width_out), dtype=bool)
    streams, tables = [], []
    for block in range(out_blocks):
        valid = (1 << min(LANES, layer["cout"] - block * LANES)) - 1
        entries, table = [], []
        for row in range(height_out):
            table.append(len(entries))
            for column in range(width_out):
                if rng.random() >= position_retain:
                    continue
                lane_bits = sum(1 << lane for lane in range(LANES) if rng.random() < retain) & valid
                if not lane_bits:
                    continue
                for lane in range(LANES):
                    retained[block * LANES + lane, row, column] = (lane_bits >> lane) & 1
                if junk:
                    lane_bits |= int(rng.integers(0, 1 << 16)) & ~valid & 0xFFFF
                entries.append(column | row << 7 | lane_bits << 16)
        table.append(len(entries))
        streams.append(entries)
        tables.append(table)
    return streams, tables, retained


def write_input(rng, builder, layer, spikes, extpad, slack, corruptions):
    """Encode layer 0 spikes [t, c, y, x], corrupting the rows named in corruptions"""
    height, width, code_width = layer["h"], layer["w"], layer["wi"]
    in_blocks = ceil_div(layer["cin"], LANES)
    dir_beats = ceil_div(height, 4)
    bound = packet_bound(width, code_width)
    region_bytes = (dir_beats + height * bound) * BEAT
    ext = (1 << code_width) - 1
    t_adjacent = bool(rng.integers(0, 2))
    base = builder.allocate(layer["t"] * in_blocks * region_bytes)
    layer["in_base"] = base
    layer["in_t_stride"] = region_bytes if t_adjacent else in_blocks * region_bytes
    layer["in_ib_stride"] = layer["t"] * region_bytes if t_adjacent else region_bytes
    for t in range(layer["t"]):
        for in_block in range(in_blocks):
            region = base + t * layer["in_t_stride"] + in_block * layer["in_ib_stride"]
            image = bytearray(region_bytes)
            offset = dir_beats
            entries = []
            for row in range(height):
                kind = corruptions.get((t, in_block, row))
                codes = []
                for lane in range(LANES):
                    channel = in_block * LANES + lane
                    if channel >= layer["cin"]:
                        codes.append([])
                        continue
                    columns = np.flatnonzero(spikes[t, channel, row]).tolist()
                    if kind == "column" and lane == 0:
                        columns.append(width + int(rng.integers(0, 3)))
                    lane_codes = encode_channel(columns, code_width)
                    if kind == "count" and lane == 0:
                        lane_codes += [0] * (width + 1 - len(lane_codes))
                    if rng.random() < extpad:
                        lane_codes += [ext] * min(int(rng.integers(1, 4)), width - len(lane_codes))
                    codes.append(lane_codes)
                packet = bytearray(encode_packet(codes, code_width))

                # A countspan row keeps only its header, so that the next packet starts on the next beat
                spanned = corruptions.get((t, in_block, row - 1)) == "countspan"
                if kind == "countspan":
                    lanes_used = min(LANES, layer["cin"] - in_block * LANES)
                    packet = packet[:LANES]
                    packet[int(rng.integers(0, lanes_used))] = int(rng.integers(width + 1, 256))
                length = len(packet) // BEAT
                budget = dir_beats + (row + 1) * bound
                if kind != "countspan" and rng.random() < slack:
                    skip = int(rng.integers(0, 3))
                    if not spanned and offset + skip + length <= budget:
                        offset += skip
                    while length < bound and offset + length < budget and rng.random() < 0.7:
                        packet += rng.integers(0, 256, size=BEAT, dtype=np.uint8).tobytes()
                        length += 1
                image[offset * BEAT:(offset + length) * BEAT] = packet
                entries.append([offset, length, 1 + ceil_div(sum(packet[:LANES]) * code_width, 128)])
                offset += length
            for row in range(height):
                kind = corruptions.get((t, in_block, row))
                offset, length, needed = entries[row]
                header = offset * BEAT + int(rng.integers(0, LANES))
                if kind == "len0":
                    length = 0
                elif kind == "lenbig":
                    length = bound + 1
                elif kind == "offlow":
                    offset = int(rng.integers(0, dir_beats))
                elif kind == "offend":
                    offset = dir_beats + height * bound - length + 1
                elif kind == "overlap":
                    offset = entries[row - 1][0]
                elif kind == "countspan":
                    length = int(rng.integers(2, min(bound, 1 + entries[row + 1][1]) + 1))
                elif kind == "short":
                    if needed > 1:
                        length = needed - 1
                    else:
                        image[header] = 1
                struct.pack_into("<I", image, 4 * row, offset | length << 24)
            builder.memory.write(region, image)


def build_chain(rng, specs, corruption_kinds=()):
    builder = Builder(rng, 0x00400000 + BEAT * int(rng.integers(0, 1 << 16)))
    layers = []
    desc_addrs = [builder.allocate(128) for _ in specs]
    truth = []
    for index, spec in enumerate(specs):
        layer = dict(spec)
        if index:
            previous = layers[-1]
            layer.update(h=out_size(previous["h"], previous["k"], previous["s"], previous["p"]),
                         w=out_size(previous["w"], previous["k"], previous["s"], previous["p"]),
                         cin=previous["cout"], wi=previous["wo"], t=previous["t"],
                         in_base=previous["out_base"], in_t_stride=previous["out_t_stride"],
                         in_ib_stride=previous["out_ob_stride"])
        height_out = out_size(layer["h"], layer["k"], layer["s"], layer["p"])
        width_out = out_size(layer["w"], layer["k"], layer["s"], layer["p"])
        in_blocks, out_blocks = ceil_div(layer["cin"], LANES), ceil_div(layer["cout"], LANES)
        layer["last"] = int(index == len(specs) - 1)
        layer["next"] = 0 if layer["last"] else desc_addrs[index + 1]

        corruptions = {}
        if index == 0:
            spikes = rng.random((layer["t"], layer["cin"], layer["h"], layer["w"])) < layer["density"]
            if layer.get("alternate"):
                upper = np.arange(layer["cin"]) % LANES >= LANES // 2
                for t in range(layer["t"]):
                    spikes[t, upper != bool(t & 1)] = False
            last_row = min(layer["h"] - 1, (height_out - 1) * layer["s"] - layer["p"] + layer["k"] - 1)
            # A countspan row also claims the row after it, whose packet its length covers
            taken = set()
            for kind in corruption_kinds:
                first = 1 if kind == "overlap" else 0
                last = min(last_row, layer["h"] - 2) if kind == "countspan" else last_row
                if last < first:
                    raise ValueError("no room for a %s row in a map of %d rows" % (kind, layer["h"]))
                for _ in range(1000):
                    key = (int(rng.integers(0, layer["t"])), int(rng.integers(0, in_blocks)),
                           int(rng.integers(first, last + 1)))
                    claimed = {key, key[:2] + (key[2] + 1,)} if kind == "countspan" else {key}
                    if not claimed & taken:
                        break
                else:
                    raise ValueError("no free row for a %s corruption" % kind)
                taken |= claimed
                corruptions[key] = kind
            write_input(rng, builder, layer, spikes, layer.get("extpad", 0), layer.get("slack", 0), corruptions)
            truth.append(spikes)

        data, dense = make_weights(rng, layer, builder, layer.get("wdensity", 1.0))
        layer["weight_base"] = builder.allocate(len(data))
        builder.memory.write(layer["weight_base"], data)

        streams, tables, retained = make_masks(rng, layer, height_out, width_out, layer["retain"],
                                               layer.get("pretain", 1.0), layer.get("junk", 0))
        most = max(1, max(len(stream) for stream in streams))
        layer["mask_ob_stride"] = ceil_div(4 * most, BEAT) * BEAT
        layer["mask_base"] = builder.allocate(out_blocks * layer["mask_ob_stride"])
        table_stride = 16 * ceil_div(height_out + 1, 4)
        layer["rowptr_base"] = builder.allocate(out_blocks * table_stride)
        for block in range(out_blocks):
            builder.memory.write(layer["mask_base"] + block * layer["mask_ob_stride"],
                                 struct.pack("<%dI" % len(streams[block]), *streams[block]))
            table = tables[block] + [0] * (table_stride // 4 - len(tables[block]))
            builder.memory.write(layer["rowptr_base"] + block * table_stride, struct.pack("<%dI" % len(table), *table))

        region_bytes = (ceil_div(height_out, 4) + height_out * packet_bound(width_out, layer["wo"])) * BEAT
        span = region_bytes + 2 * BEAT
        layer["out_base"] = builder.allocate(layer["t"] * out_blocks * span)
        if rng.integers(0, 2):
            layer["out_t_stride"], layer["out_ob_stride"] = span, layer["t"] * span
        else:
            layer["out_t_stride"], layer["out_ob_stride"] = out_blocks * span, span
        layer["membrane_ob_stride"] = ceil_div(32 * most, BEAT) * BEAT + BEAT
        layer["membrane_base"] = builder.allocate(out_blocks * layer["membrane_ob_stride"])
        layer["count_base"] = builder.allocate(out_blocks * LANES * 4)
        layers.append(layer)
        truth.append((dense, retained))

    for addr, layer in zip(desc_addrs, layers):
        builder.memory.write(addr, pack_descriptor(layer))
    return builder.memory, desc_addrs[0], layers, truth, bool(corruption_kinds)


def dense_reference(layers, truth):
    """Straight NumPy convolution and LIF of the generated tensors, fed layer to layer"""
    spikes = truth[0]
    outputs = []
    for index, layer in enumerate(layers):
        dense, retained = truth[index + 1]
        kernel, stride, pad = layer["k"], layer["s"], layer["p"]
        height_out = out_size(layer["h"], kernel, stride, pad)
        width_out = out_size(layer["w"], kernel, stride, pad)
        padded = np.pad(spikes[:, :layer["cin"]].astype(np.int64), ((0, 0), (0, 0), (pad, pad), (pad, pad)))
        current = np.zeros((layer["t"], dense.shape[0], height_out, width_out), dtype=np.int64)
        for kernel_y in range(kernel):
            for kernel_x in range(kernel):
                taps = padded[:, :, kernel_y:kernel_y + stride * (height_out - 1) + 1:stride,
                              kernel_x:kernel_x + stride * (width_out - 1) + 1:stride]
                current += np.einsum("oc,tcyx->toyx", dense[:, :layer["cin"], kernel_y, kernel_x], taps)
        membrane = np.zeros(current.shape[1:], dtype=np.int64)
        fired_all = np.zeros(current.shape, dtype=bool)
        saturated = dict.fromkeys(SATURATION_KINDS, 0)
        for t in range(layer["t"]):
            count_saturations(saturated, np.floor_divide(membrane * layer["leak"], 256), current[t], retained)
            value = np.floor_divide(membrane * layer["leak"], 256) + np.clip(current[t], -32768, 32767)
            value = np.clip(value, -32768, 32767)
            fired = (value >= layer["thr"]) & retained
            value = np.where(fired, value - layer["thr"] if layer["sub"] else 0, value)
            membrane = np.where(retained, value, 0)
            fired_all[t] = fired
        outputs.append((fired_all, membrane, saturated))
        spikes = fired_all
    return outputs


# Comparison with the C model

def run_model(binary, memory, chain_base, workdir, name):
    source = os.path.join(workdir, name + ".img")
    target = os.path.join(workdir, name + ".out.img")
    memory.save(source, chain_base)
    process = subprocess.run([binary, "run", source, target], capture_output=True, text=True)
    if process.returncode:
        raise RuntimeError("model failed: " + process.stderr)
    registers = {}
    for line in process.stdout.split("\n"):
        if line.strip():
            key, value = line.split()
            registers[key] = None if value == "?" else int(value)
    expected, _ = Memory.load(target)
    return registers, expected


def image_differences(ours, theirs):
    differences = []
    for page in sorted(set(ours.pages) | set(theirs.pages)):
        mine, model = ours.read(page * PAGE, PAGE), theirs.read(page * PAGE, PAGE)
        if mine != model:
            offset = next(index for index in range(PAGE) if mine[index] != model[index])
            differences.append("image differs at 0x%08x: model %02x, numpy %02x" % (
                page * PAGE + offset, model[offset], mine[offset]))
    return differences


def compare(name, model_registers, model_memory, chain, counters, stop_addr, memory, reference=None):
    errors = image_differences(memory, model_memory)
    layers_done = len(chain)
    want = dict(err_code=4 if stop_addr is not None else 0, layers_done=layers_done,
                malformed_rows=counters["malformed"], stream_err=int(counters["stream"]),
                events=counters["events"], adds=counters["adds"])
    for kind in SATURATION_KINDS:
        want["saturated_" + kind] = counters["saturated"][kind]
    if stop_addr is not None:
        want["err_addr"] = stop_addr
        del want["malformed_rows"], want["stream_err"], want["events"], want["adds"]
        for kind in SATURATION_KINDS:
            del want["saturated_" + kind]
    for key, value in want.items():
        if model_registers.get(key) != value:
            errors.append("%s: model %s, numpy %s" % (key, model_registers.get(key), value))

    if reference is not None and stop_addr is None:
        dense = {kind: sum(layer[2][kind] for layer in reference[:layers_done]) for kind in SATURATION_KINDS}
        if dense != counters["saturated"]:
            errors.append("saturations: windowed %s, dense %s" % (counters["saturated"], dense))

    for index, (layer, result, (regions, membranes, counts)) in enumerate(chain):
        parsed = result["parsed"]
        for (t, block), (region, data) in regions.items():
            spikes, problems = decode_region_strict(model_memory, region, parsed["height_out"],
                                                    parsed["width_out"], layer["wo"])
            errors += ["layer %d t %d ob %d: %s" % (index, t, block, problem) for problem in problems[:3]]
            want_spikes = result["spikes"][t, block * LANES:(block + 1) * LANES]
            if not np.array_equal(spikes, want_spikes):
                lane, row, column = np.argwhere(spikes != want_spikes)[0]
                errors.append("layer %d t %d ob %d lane %d row %d column %d: model spike %d, numpy %d" % (
                    index, t, block, lane, row, column, spikes[lane, row, column], want_spikes[lane, row, column]))
            if model_memory.read(region, len(data)) != data:
                errors.append("layer %d t %d ob %d: region bytes differ" % (index, t, block))
            if reference is not None:
                fired = reference[index][0]
                channels = min(LANES, layer["cout"] - block * LANES)
                if not np.array_equal(fired[t, block * LANES:block * LANES + channels], want_spikes[:channels]):
                    errors.append("layer %d t %d ob %d: windowed evaluation differs from the dense convolution"
                                  % (index, t, block))
        for (block, ordinal), (addr, data) in membranes.items():
            got = model_memory.read(addr, 32)
            if got != data:
                errors.append("layer %d ob %d ordinal %d membranes: model %s, numpy %s" % (
                    index, block, ordinal, struct.unpack("<16h", got), struct.unpack("<16h", data)))
        if reference is not None and layer["mem"]:
            membrane = reference[index][1]
            if not np.array_equal(membrane[:layer["cout"]], result["membrane"][:layer["cout"]]):
                errors.append("layer %d: windowed membranes differ from the dense LIF" % index)
        if counts is not None and model_memory.read(counts[0], len(counts[1])) != counts[1]:
            errors.append("layer %d: class counts differ" % index)
    for error in errors[:10]:
        print("crosscheck %s: %s" % (name, error))
    return not errors


def layer_spec(rng, **keys):
    spec = dict(h=8, w=8, cin=16, cout=16, k=3, s=1, p=1, t=2, wi=4, wo=4, leak=int(rng.integers(0, 256)),
                thr=int(rng.integers(1, 200)), sub=int(rng.integers(0, 2)), mem=1, cls=int(rng.integers(0, 2)),
                density=0.3, retain=0.6, wmin=-64, wmax=64)
    spec.update(keys)
    return spec


def cases(rng):
    index = 0
    for kernel in (1, 3, 5, 7):
        for stride in (1, 2):
            for pad in range((kernel - 1) // 2 + 1):
                low = max(1, kernel - 2 * pad)
                yield "k%d_s%d_p%d" % (kernel, stride, pad), [layer_spec(
                    rng, k=kernel, s=stride, p=pad, h=int(rng.integers(low, 13)), w=int(rng.integers(low, 20)),
                    cin=int(rng.integers(1, 40)), cout=int(rng.integers(1, 40)), t=int(rng.integers(1, 4)),
                    wi=3 + index % 6, wo=3 + (index * 5 + 2) % 6, wdensity=0.8, extpad=0.2, slack=0.2)], ()
                index += 1
    for width in range(3, 9):
        yield "code%d" % width, [layer_spec(rng, h=6, w=128, wi=width, wo=width, density=0.05, k=3, s=1 + width % 2,
                                            edge=0.3)], ()
    yield "saturation", [layer_spec(rng, h=6, w=6, cin=64, cout=16, k=7, p=3, density=0.9, wmin=100, wmax=127,
                                    thr=32767, leak=255)], ()
    yield "negative", [layer_spec(rng, h=6, w=6, cin=64, cout=16, k=7, p=3, density=0.9, wmin=-128, wmax=-100,
                                  leak=255)], ()
    yield "passes_tiles", [layer_spec(rng, h=40, w=64, cin=20, cout=75, k=3, t=2, density=0.1, retain=0.3,
                                      pretain=0.7, junk=1)], ()
    yield "row_limit", [layer_spec(rng, h=100, w=16, cin=16, cout=40, k=3, t=2, density=0.2, retain=0.05,
                                   pretain=0.01)], ("len0", "overlap", "overlap", "count", "offend")
    yield "window_limit", [layer_spec(rng, h=40, w=128, cin=16, cout=20, k=7, p=3, t=1, density=0.05, retain=0.05,
                                      pretain=0.02)], ("len0", "overlap", "short", "overlap", "lenbig")
    yield "tall", [layer_spec(rng, h=70, w=16, cin=16, cout=20, k=5, p=2, t=1, density=0.2, retain=0.05,
                              pretain=0.2)], ()
    yield "wide_window", [layer_spec(rng, h=24, w=128, cin=16, cout=16, k=7, p=3, t=1, density=0.05,
                                     retain=0.02, pretain=0.1)], ()
    for number in range(3):
        depth = 2 + number
        specs = [layer_spec(rng, h=int(rng.integers(8, 20)), w=int(rng.integers(8, 20)), cin=int(rng.integers(1, 33)),
                            cout=int(rng.integers(1, 33)), t=int(rng.integers(1, 4)), thr=int(rng.integers(1, 60)),
                            wi=int(rng.integers(3, 9)), wo=int(rng.integers(3, 9)), k=int(rng.choice([1, 3, 5])))]
        for _ in range(depth - 1):
            specs.append(layer_spec(rng, cout=int(rng.integers(1, 33)), wo=int(rng.integers(3, 9)),
                                    k=int(rng.choice([1, 3])), s=int(rng.integers(1, 3)), thr=int(rng.integers(1, 60))))
        for spec in specs:
            spec["p"] = (spec["k"] - 1) // 2
        yield "chain%d" % number, specs, ()
    kinds = ("len0", "lenbig", "offlow", "offend", "overlap", "count", "short", "column", "countspan")
    for kind in kinds:
        yield "malformed_" + kind, [layer_spec(rng, h=20, w=64, cin=20, cout=20, k=3, t=2, density=0.2, retain=0.9)], \
            (kind, kind, kind)
    yield "malformed_mix", [layer_spec(rng, h=40, w=64, cin=16, cout=72, k=3, t=2, density=0.2, retain=0.9),
                            layer_spec(rng, cout=16, k=1, p=0)], kinds * 2
    # Currents near the membrane range, so that membranes overflow after one or more timesteps
    saturating = dict(h=8, w=8, cin=80, cout=32, k=3, p=1, t=6, density=0.9, retain=0.7)
    yield "saturation_subtract", [layer_spec(rng, wmin=96, wmax=127, thr=12000, leak=250, sub=1,
                                             needs=("current_high", "membrane_high"), **saturating)], ()
    yield "saturation_zero", [layer_spec(rng, wmin=96, wmax=127, thr=32767, leak=255, sub=0,
                                         needs=("current_high", "membrane_high"), **saturating)], ()
    yield "saturation_negative", [layer_spec(rng, wmin=-128, wmax=-97, thr=64, leak=255,
                                             needs=("current_low", "membrane_low"),
                                             **dict(saturating, t=4))], ()
    yield "saturation_alternate", [layer_spec(rng, h=8, w=8, cin=64, cout=32, k=5, p=2, t=6, density=0.9,
                                              retain=0.7, wmin=-128, wmax=-100, alternate=1, thr=100, leak=255,
                                              sub=1, needs=SATURATION_KINDS[:2] + SATURATION_KINDS[3:])], ()


def spanned_reached(name, counters):
    """A countspan case counts for nothing unless a row failed the offset check behind its header"""
    print("crosscheck %s: %d rows failed the offset check behind a row with a bad header" % (
        name, counters["spanned"]))
    return counters["spanned"] > 0


def run_generated(binary, workdir, spec, seed):
    """Images from the C generator, evaluated independently here"""
    source = os.path.join(workdir, "generated.img")
    process = subprocess.run([binary, "build", spec, str(seed), source], capture_output=True, text=True)
    if process.returncode:
        raise RuntimeError("generator failed for %r: %s" % (spec, process.stdout + process.stderr))
    memory, chain_base = Memory.load(source)
    registers, expected = run_model(binary, memory.copy(), chain_base, workdir, "generated")
    chain, counters, stop_addr = evaluate_chain(memory, chain_base)
    name = "generated %r seed %d" % (spec, seed)
    ok = compare(name, registers, expected, chain, counters, stop_addr, memory)
    if "countspan" in spec and not spanned_reached(name, counters):
        ok = False
    return chain, ok


GENERATED = [
    "",
    "h=32 w=32 cin=40 cout=70 k=3 t=3 wi=3 wo=5 density=0.1 retain=0.3 extpad=0.2 slack=0.3 edge=0.1",
    "h=20 w=100 cin=16 cout=16 k=5 s=2 p=1 t=2 wi=8 wo=3 wdensity=0.6 junk=1; cout=24 k=3; cout=8 k=1 cls=1",
    "h=50 w=30 cin=8 cout=100 k=7 p=3 t=1 retain=0.05 pretain=0.5 reset=zero mem=1",
    "@malformed=overlap:6 @malformed=short:2 @malformed=column:2 @malformed=count h=40 w=64 k=3 retain=0.9",
    "@masktable=rowfull:1 h=12 w=12; cout=20",
    "h=8 w=8 cin=80 cout=32 k=3 t=6 density=0.9 wmin=96 wmax=127 thr=12000 leak=250 retain=0.7",
    "h=8 w=8 cin=64 cout=32 k=5 t=6 density=0.9 wmin=-128 wmax=-100 alternate=1 thr=100 leak=255 retain=0.7",
    "@malformed=countspan:4 @malformed=overlap:2 h=24 w=40 cin=20 k=3 retain=0.9 slack=0.3",
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="esn_model binary")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)

    total_layers = 0
    failures = []
    with tempfile.TemporaryDirectory() as workdir:
        for name, specs, corruption_kinds in cases(rng):
            memory, chain_base, layers, truth, corrupted = build_chain(rng, specs, corruption_kinds)
            registers, expected = run_model(arguments.model, memory.copy(), chain_base, workdir, name)
            chain, counters, stop_addr = evaluate_chain(memory, chain_base)
            reference = None if corrupted else dense_reference(layers, truth)
            if not compare(name, registers, expected, chain, counters, stop_addr, memory, reference):
                failures.append(name)
            if "countspan" in corruption_kinds and not spanned_reached(name, counters):
                failures.append(name)
            for index, layer in enumerate(layers):
                for kind in layer.get("needs", ()):
                    if reference is None or reference[index][2][kind] == 0:
                        print("crosscheck %s: layer %d has no update of saturation kind %s" % (name, index, kind))
                        failures.append(name)
                if layer.get("needs"):
                    print("crosscheck %s: layer %d saturations %s" % (name, index, reference[index][2]))
            total_layers += len(chain)
        for number, spec in enumerate(GENERATED):
            chain, ok = run_generated(arguments.model, workdir, spec, arguments.seed + number)
            total_layers += len(chain)
            if not ok:
                failures.append("generated %d" % number)

    verdict = "FAIL (%s)" % ", ".join(failures) if failures else "PASS"
    print("crosscheck: %d layers compared against NumPy, %s" % (total_layers, verdict))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
