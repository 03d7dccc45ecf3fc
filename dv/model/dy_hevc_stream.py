#!/usr/bin/env python3
# =============================================================================
# dy_hevc_stream.py : H.265 stream from syntax records, checked by ffmpeg
# =============================================================================
"""Writes an H.265 stream from a dump of syntax-stream beats, decodes it with
ffmpeg and compares the picture with a reconstruction.

The dump holds a line "width height bit_depth tile_cols pic_qp", then one line
"tile tdata tuser tlast" per beat, tdata in hexadecimal. Deblocking and SAO are
off in the stream, so the decoded picture is the pre-filter reconstruction.

usage: dy_hevc_stream.py DUMP RECON_YUV [STREAM_OUT]
"""

import subprocess
import sys
import tempfile

# =============================================================================
# CABAC tables of H.265 clause 9.3
# =============================================================================

RANGE_LPS = (
    (128, 176, 208, 240), (128, 167, 197, 227), (128, 158, 187, 216), (123, 150, 178, 205),
    (116, 142, 169, 195), (111, 135, 160, 185), (105, 128, 152, 175), (100, 122, 144, 166),
    (95, 116, 137, 158), (90, 110, 130, 150), (85, 104, 123, 142), (81, 99, 117, 135),
    (77, 94, 111, 128), (73, 89, 105, 122), (69, 85, 100, 116), (66, 80, 95, 110),
    (62, 76, 90, 104), (59, 72, 86, 99), (56, 69, 81, 94), (53, 65, 77, 89),
    (51, 62, 73, 85), (48, 59, 69, 80), (46, 56, 66, 76), (43, 53, 63, 72),
    (41, 50, 59, 69), (39, 48, 56, 65), (37, 45, 54, 62), (35, 43, 51, 59),
    (33, 41, 48, 56), (32, 39, 46, 53), (30, 37, 43, 50), (29, 35, 41, 48),
    (27, 33, 39, 45), (26, 31, 37, 43), (24, 30, 35, 41), (23, 28, 33, 39),
    (22, 27, 32, 37), (21, 26, 30, 35), (20, 24, 29, 33), (19, 23, 27, 31),
    (18, 22, 26, 30), (17, 21, 25, 28), (16, 20, 23, 27), (15, 19, 22, 25),
    (14, 18, 21, 24), (14, 17, 20, 23), (13, 16, 19, 22), (12, 15, 18, 21),
    (12, 14, 17, 20), (11, 14, 16, 19), (11, 13, 15, 18), (10, 12, 15, 17),
    (10, 12, 14, 16), (9, 11, 13, 15), (9, 11, 12, 14), (8, 10, 12, 14),
    (8, 9, 11, 13), (7, 9, 11, 12), (7, 9, 10, 12), (7, 8, 10, 11),
    (6, 8, 9, 11), (6, 7, 9, 10), (6, 7, 8, 9), (2, 2, 2, 2))

NEXT_STATE_LPS = (
    0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12, 13, 13, 15, 15, 16, 16, 18, 18,
    19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32,
    32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63)

LAST_PREFIX_INIT = [110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79,
                    108, 123, 63]

# Initial values for I slices
CONTEXT_INIT = {
    'split_cu_flag': [139, 141, 157],
    'part_mode': [184],
    'prev_intra_luma_pred_flag': [184],
    'intra_chroma_pred_mode': [63],
    'cbf_luma': [111, 141],
    'cbf_chroma': [94, 138, 182, 154],
    'cu_qp_delta_abs': [154, 154],
    'last_x_prefix': LAST_PREFIX_INIT,
    'last_y_prefix': LAST_PREFIX_INIT,
    'coded_sub_block_flag': [91, 171, 134, 141],
    'sig_coeff_flag': [111, 111, 125, 110, 110, 94, 124, 108, 124, 107, 125, 141, 179, 153, 125,
                       107, 125, 141, 179, 153, 125, 107, 125, 141, 179, 153, 125, 140, 139, 182,
                       182, 152, 136, 152, 136, 153, 136, 139, 111, 136, 139, 111],
    'greater1_flag': [140, 92, 137, 138, 140, 152, 138, 139, 153, 74, 149, 92, 139, 107, 122,
                      152, 140, 179, 166, 182, 140, 227, 122, 197],
    'greater2_flag': [138, 153, 136, 167, 152, 152],
}

SIG_CONTEXT_4X4 = [0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8]
LAST_GROUP = [0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7] + [8] * 8 + [9] * 8
LAST_GROUP_START = [0, 1, 2, 3, 4, 6, 8, 12, 16, 24]

# =============================================================================
# Bit writer and arithmetic coder
# =============================================================================


class BitWriter:
    def __init__(self):
        self.bits = []

    def put(self, value, count):
        for i in range(count - 1, -1, -1):
            self.bits.append((value >> i) & 1)

    def put_ue(self, value):
        value += 1
        length = value.bit_length()
        self.put(0, length - 1)
        self.put(value, length)

    def put_se(self, value):
        self.put_ue(2 * value - 1 if value > 0 else -2 * value)

    def trailing_bits(self):
        self.bits.append(1)
        self.align()

    def align(self):
        while len(self.bits) % 8:
            self.bits.append(0)

    def to_bytes(self):
        data = bytearray()
        for i in range(0, len(self.bits), 8):
            byte = 0
            for bit in self.bits[i:i + 8]:
                byte = (byte << 1) | bit
            data.append(byte)
        return bytes(data)


class Cabac:
    """Arithmetic encoder of H.265 clause 9.3 with the I-slice contexts."""

    def __init__(self, slice_qp):
        self.output = BitWriter()
        self.low = 0
        self.range = 510
        self.first_bit = True
        self.outstanding = 0
        self.contexts = {}
        qp = min(max(slice_qp, 0), 51)
        for name, values in CONTEXT_INIT.items():
            states = []
            for value in values:
                slope = (value >> 4) * 5 - 45
                offset = ((value & 15) << 3) - 16
                state = min(max(((slope * qp) >> 4) + offset, 1), 126)
                mps = 1 if state > 63 else 0
                states.append([state - 64 if mps else 63 - state, mps])
            self.contexts[name] = states

    def put_bit(self, bit):
        if self.first_bit:
            self.first_bit = False
        else:
            self.output.bits.append(bit)
        while self.outstanding > 0:
            self.output.bits.append(1 - bit)
            self.outstanding -= 1

    def renormalize(self):
        while self.range < 256:
            if self.low < 256:
                self.put_bit(0)
            elif self.low >= 512:
                self.low -= 512
                self.put_bit(1)
            else:
                self.low -= 256
                self.outstanding += 1
            self.range <<= 1
            self.low <<= 1

    def decision(self, name, index, bin_value):
        context = self.contexts[name][index]
        lps = RANGE_LPS[context[0]][(self.range >> 6) & 3]
        self.range -= lps
        if bin_value != context[1]:
            self.low += self.range
            self.range = lps
            if context[0] == 0:
                context[1] = 1 - context[1]
            context[0] = NEXT_STATE_LPS[context[0]]
        else:
            context[0] = min(context[0] + 1, 62)
        self.renormalize()

    def bypass(self, bin_value):
        self.low <<= 1
        if bin_value:
            self.low += self.range
        if self.low >= 1024:
            self.put_bit(1)
            self.low -= 1024
        elif self.low < 512:
            self.put_bit(0)
        else:
            self.low -= 512
            self.outstanding += 1

    def bypass_bits(self, value, count):
        for i in range(count - 1, -1, -1):
            self.bypass((value >> i) & 1)

    # A terminating 1 flushes, and its last bit is the stop or alignment bit
    def terminate(self, bin_value):
        self.range -= 2
        if bin_value:
            self.low += self.range
            self.range = 2
            self.renormalize()
            self.put_bit((self.low >> 9) & 1)
            self.output.put(((self.low >> 7) & 3) | 1, 2)
        else:
            self.renormalize()


# =============================================================================
# Residual coding
# =============================================================================


def scan_order(side, scan):
    if scan == 1:
        return [(i % side, i // side) for i in range(side * side)]
    if scan == 2:
        return [(i // side, i % side) for i in range(side * side)]
    order = []
    x = y = 0
    while len(order) < side * side:
        while y >= 0:
            if x < side and y < side:
                order.append((x, y))
            y -= 1
            x += 1
        y = x
        x = 0
    return order


def scan_index(log2_size, mode, luma):
    if log2_size == 2 or (log2_size == 3 and luma):
        if 6 <= mode <= 14:
            return 2
        if 22 <= mode <= 30:
            return 1
    return 0


def sig_context(log2_size, component, scan, x, y, sub_x, sub_y, coded_flags):
    if log2_size == 2:
        context = SIG_CONTEXT_4X4[(y << 2) + x]
    elif x + y == 0:
        context = 0
    else:
        sub_side = 1 << (log2_size - 2)
        neighbors = 0
        if sub_x < sub_side - 1:
            neighbors += coded_flags.get((sub_x + 1, sub_y), 0)
        if sub_y < sub_side - 1:
            neighbors += coded_flags.get((sub_x, sub_y + 1), 0) << 1
        x_in, y_in = x & 3, y & 3
        if neighbors == 0:
            context = 2 if x_in + y_in == 0 else 1 if x_in + y_in < 3 else 0
        elif neighbors == 1:
            context = 2 if y_in == 0 else 1 if y_in == 1 else 0
        elif neighbors == 2:
            context = 2 if x_in == 0 else 1 if x_in == 1 else 0
        else:
            context = 2
        if component == 0 and (sub_x, sub_y) != (0, 0):
            context += 3
        if log2_size == 3:
            context += 9 if scan == 0 else 15
        else:
            context += 21 if component == 0 else 12
    return context if component == 0 else 27 + context


def put_remaining(cabac, value, rice):
    if value < (3 << rice):
        length = value >> rice
        cabac.bypass_bits((1 << (length + 1)) - 2, length + 1)
        cabac.bypass_bits(value % (1 << rice), rice)
        return
    length = rice
    value -= 3 << rice
    while value >= (1 << length):
        value -= 1 << length
        length += 1
    cabac.bypass_bits((1 << (3 + length + 1 - rice)) - 2, 3 + length + 1 - rice)
    cabac.bypass_bits(value, length)


def residual_coding(cabac, levels, log2_size, component, mode):
    """levels holds the TU in the scan order of the record."""
    scan = scan_index(log2_size, mode, component == 0)
    sub_scan = scan_order(1 << (log2_size - 2), scan)
    inner_scan = scan_order(4, scan)
    coefficient = {}
    for i, level in enumerate(levels):
        sub_x, sub_y = sub_scan[i // 16]
        inner_x, inner_y = inner_scan[i % 16]
        coefficient[(sub_x * 4 + inner_x, sub_y * 4 + inner_y)] = level

    last = max(i for i, level in enumerate(levels) if level != 0)
    last_sub, last_pos = last // 16, last % 16
    last_x = sub_scan[last_sub][0] * 4 + inner_scan[last_pos][0]
    last_y = sub_scan[last_sub][1] * 4 + inner_scan[last_pos][1]
    if scan == 2:
        last_x, last_y = last_y, last_x

    # Last position
    if component == 0:
        offset = 3 * (log2_size - 2) + ((log2_size - 1) >> 2)
        shift = (log2_size + 1) >> 2
    else:
        offset = 15
        shift = log2_size - 2
    largest = (log2_size << 1) - 1
    for name, position in (('last_x_prefix', last_x), ('last_y_prefix', last_y)):
        prefix = LAST_GROUP[position]
        for b in range(prefix):
            cabac.decision(name, offset + (b >> shift), 1)
        if prefix < largest:
            cabac.decision(name, offset + (prefix >> shift), 0)
    for position in (last_x, last_y):
        prefix = LAST_GROUP[position]
        if prefix > 3:
            cabac.bypass_bits(position - LAST_GROUP_START[prefix], (prefix >> 1) - 1)

    # Sub-blocks from the last one down
    sub_side = 1 << (log2_size - 2)
    coded_flags = {}
    greater1_context = 1
    for i in range(last_sub, -1, -1):
        sub_x, sub_y = sub_scan[i]
        positions = [(sub_x * 4 + inner_scan[k][0], sub_y * 4 + inner_scan[k][1]) for k in range(16)]
        infer_dc = False
        if 0 < i < last_sub:
            nonzero = int(any(coefficient[p] != 0 for p in positions))
            context = 0
            if sub_x < sub_side - 1:
                context |= coded_flags.get((sub_x + 1, sub_y), 0)
            if sub_y < sub_side - 1:
                context |= coded_flags.get((sub_x, sub_y + 1), 0)
            cabac.decision('coded_sub_block_flag', context + (2 if component else 0), nonzero)
            coded_flags[(sub_x, sub_y)] = nonzero
            infer_dc = True
        else:
            coded_flags[(sub_x, sub_y)] = 1
        if not coded_flags[(sub_x, sub_y)]:
            continue

        significant = {}
        if i == last_sub:
            significant[last_pos] = 1
        start = last_pos - 1 if i == last_sub else 15
        for k in range(start, -1, -1):
            x, y = positions[k]
            flag = int(coefficient[(x, y)] != 0)
            if k > 0 or not infer_dc:
                cabac.decision('sig_coeff_flag',
                               sig_context(log2_size, component, scan, x, y, sub_x, sub_y, coded_flags),
                               flag)
                if flag:
                    infer_dc = False
            significant[k] = flag if (k > 0 or not infer_dc) else 1

        order = [k for k in range(15, -1, -1) if significant.get(k)]
        context_set = 0 if (i == 0 or component > 0) else 2
        if greater1_context == 0:
            context_set += 1
        greater1_context = 1
        greater1 = {}
        first_greater1 = -1
        for k in order[:8]:
            flag = int(abs(coefficient[positions[k]]) > 1)
            cabac.decision('greater1_flag', context_set * 4 + greater1_context + (16 if component else 0), flag)
            greater1[k] = flag
            if flag:
                greater1_context = 0
                if first_greater1 < 0:
                    first_greater1 = k
            elif 0 < greater1_context < 3:
                greater1_context += 1
        greater2 = {}
        if first_greater1 >= 0:
            greater2[first_greater1] = int(abs(coefficient[positions[first_greater1]]) > 2)
            cabac.decision('greater2_flag', context_set + (4 if component else 0), greater2[first_greater1])
        for k in order:
            cabac.bypass(int(coefficient[positions[k]] < 0))

        rice = 0
        for count, k in enumerate(order):
            base = 1 + greater1.get(k, 0) + greater2.get(k, 0)
            if base == ((3 if k == first_greater1 else 2) if count < 8 else 1):
                magnitude = abs(coefficient[positions[k]])
                put_remaining(cabac, magnitude - base, rice)
                if magnitude > 3 * (1 << rice):
                    rice = min(rice + 1, 4)


# =============================================================================
# Records
# =============================================================================


def bits_of(value, low, count):
    return (value >> low) & ((1 << count) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def read_dump(file_name):
    lines = [line for line in open(file_name).read().split('\n') if line.strip()]
    width, height, depth, tiles, pic_qp = map(int, lines[0].split())
    beats = {tile: [] for tile in range(4)}
    for line in lines[1:]:
        tile, data, _, last = line.split()
        beats[int(tile)].append((int(data, 16), int(last)))
    return width, height, depth, tiles, pic_qp, beats


def parse_packets(beats, width, height, tiles):
    ctus = {}
    for tile in range(tiles):
        stream = beats[tile]
        index = 0

        def take():
            nonlocal index
            if index >= len(stream):
                raise ValueError('tile %d: packet ends early' % tile)
            index += 1
            return stream[index - 1]

        def take_levels(count):
            levels = []
            for _ in range(count // 8):
                data = take()[0]
                levels += [signed(bits_of(data, 16 * i, 16), 16) for i in range(8)]
            return levels

        def take_cu(ctu_x, ctu_y, x0, y0, side, cus):
            data = take()[0]
            size = 8 << bits_of(data, 6, 2)
            position = (ctu_x * 64 + bits_of(data, 0, 3) * 8, ctu_y * 64 + bits_of(data, 3, 3) * 8)
            if position != (x0, y0) or size != side:
                raise ValueError('CU beat at (%d,%d) size %d, quadtree gives (%d,%d) size %d'
                                 % (position + (size, x0, y0, side)))
            nxn = bits_of(data, 8, 1)
            pus = []
            for k in range(4 if nxn else 1):
                fields = bits_of(data, 24 + 16 * k, 16)
                pus.append(dict(mode=bits_of(fields, 0, 6), flag=bits_of(fields, 6, 1),
                                mpm_idx=bits_of(fields, 7, 2), rem=bits_of(fields, 9, 5)))
            luma_side = 4 if nxn else size
            chroma_side = 4 if size == 8 else size // 2
            luma = [take_levels(luma_side ** 2) if bits_of(data, 9 + k, 1) else None for k in range(len(pus))]
            chroma = [take_levels(chroma_side ** 2) if bits_of(data, 13 + c, 1) else None for c in range(2)]
            cus[position] = dict(size=size, nxn=nxn, pus=pus, luma=luma, chroma=chroma,
                                 chroma_ipm=bits_of(data, 15, 3), chroma_mode=bits_of(data, 18, 6))

        # CU beats of a region follow its split flags in z-order
        def take_node(ctu_x, ctu_y, x0, y0, side, flags, splits, cus):
            if side == 8:
                split = False
            elif side == 32:
                split = bool(bits_of(flags, 2, 1))
            else:
                split = bool(bits_of(flags, 3 + ((y0 % 32) // 16) * 2 + (x0 % 32) // 16, 1))
            splits[(x0, y0, side)] = split
            if not split:
                take_cu(ctu_x, ctu_y, x0, y0, side, cus)
                return
            half = side // 2
            for k in range(4):
                x1, y1 = x0 + (k % 2) * half, y0 + (k // 2) * half
                if x1 < width and y1 < height:
                    take_node(ctu_x, ctu_y, x1, y1, half, flags, splits, cus)

        while index < len(stream):
            start = index
            header = take()[0]
            ctu_x, ctu_y = bits_of(header, 4, 6), bits_of(header, 10, 6)
            cus = {}
            splits = {(ctu_x * 64, ctu_y * 64, 64): True}
            for region in range(4):
                x0, y0 = ctu_x * 64 + (region % 2) * 32, ctu_y * 64 + (region // 2) * 32
                if x0 >= width or y0 >= height:
                    continue
                flags = take()[0]
                if bits_of(flags, 0, 2) != region or flags >> 7:
                    raise ValueError('CTU (%d,%d): region beat %x for region %d'
                                     % (ctu_x, ctu_y, flags, region))
                take_node(ctu_x, ctu_y, x0, y0, 32, flags, splits, cus)
            if [last for _, last in stream[start:index]] != [0] * (index - start - 1) + [1]:
                raise ValueError('CTU (%d,%d): TLAST not on the last beat only' % (ctu_x, ctu_y))
            ctus[(ctu_x, ctu_y)] = dict(qp=signed(bits_of(header, 18, 7), 7), cus=cus, splits=splits)
    return ctus


# =============================================================================
# Stream
# =============================================================================


def profile_tier_level(bits, depth):
    profile = 2 if depth > 8 else 1
    bits.put(0, 2)
    bits.put(0, 1)
    bits.put(profile, 5)
    for j in range(32):
        bits.put(1 if (j == profile or (profile == 1 and j == 2)) else 0, 1)
    bits.put(0b1001, 4)
    bits.put(0, 44)
    bits.put(153, 8)


def nal_unit(kind, payload):
    data = bytearray(b'\x00\x00\x00\x01')
    data += bytes([kind << 1, 1])
    zeros = 0
    for byte in payload:
        if zeros >= 2 and byte <= 3:
            data.append(3)
            zeros = 0
        data.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(data)


def parameter_sets(width, height, depth, tiles, pic_qp):
    vps = BitWriter()
    for value, count in ((0, 4), (1, 1), (1, 1), (0, 6), (0, 3), (1, 1), (0xffff, 16)):
        vps.put(value, count)
    profile_tier_level(vps, depth)
    vps.put(1, 1)
    for _ in range(3):
        vps.put_ue(0)
    vps.put(0, 6)
    vps.put_ue(0)
    vps.put(0, 2)
    vps.trailing_bits()

    sps = BitWriter()
    sps.put(0, 4)
    sps.put(0, 3)
    sps.put(1, 1)
    profile_tier_level(sps, depth)
    sps.put_ue(0)
    sps.put_ue(1)
    sps.put_ue(width)
    sps.put_ue(height)
    sps.put(0, 1)
    sps.put_ue(depth - 8)
    sps.put_ue(depth - 8)
    sps.put_ue(4)
    sps.put(1, 1)
    for value in (0, 0, 0, 0, 3, 0, 3, 0, 0):
        sps.put_ue(value)
    sps.put(0, 4)
    sps.put_ue(0)
    sps.put(0, 2)
    sps.put(1, 1)  # strong_intra_smoothing_enabled_flag
    sps.put(0, 2)
    sps.trailing_bits()

    pps = BitWriter()
    pps.put_ue(0)
    pps.put_ue(0)
    pps.put(0, 7)
    pps.put_ue(0)
    pps.put_ue(0)
    pps.put_se(pic_qp - 26)
    pps.put(0, 2)
    pps.put(1, 1)  # cu_qp_delta_enabled_flag
    pps.put_ue(0)
    pps.put_se(0)
    pps.put_se(0)
    pps.put(0, 4)
    pps.put(1 if tiles > 1 else 0, 1)
    pps.put(0, 1)
    if tiles > 1:
        pps.put_ue(tiles - 1)
        pps.put_ue(0)
        pps.put(1, 1)
        pps.put(0, 1)
    pps.put(0, 1)
    pps.put(0b101, 3)  # deblocking control present, disabled
    pps.put(0, 2)
    pps.put_ue(0)
    pps.put(0, 2)
    pps.trailing_bits()
    return nal_unit(32, vps.to_bytes()) + nal_unit(33, sps.to_bytes()) + nal_unit(34, pps.to_bytes())


def slice_data(width, height, tiles, pic_qp, qp_offset, ctus):
    ctu_cols = (width + 63) // 64
    ctu_rows = (height + 63) // 64
    bounds = [(i * ctu_cols) // tiles for i in range(tiles + 1)]
    tile_of_col = {col: tile for tile in range(tiles) for col in range(bounds[tile], bounds[tile + 1])}
    depth_map = {}

    def available(x, x_nbr, y_nbr):
        if x_nbr < 0 or y_nbr < 0 or x_nbr >= width or y_nbr >= height:
            return False
        if tile_of_col[x_nbr // 64] != tile_of_col[x // 64]:
            return False
        return (x_nbr // 8, y_nbr // 8) in depth_map

    substreams = []
    for tile in range(tiles):
        cabac = Cabac(pic_qp)
        qp_prev = pic_qp
        order = [(col, row) for row in range(ctu_rows) for col in range(bounds[tile], bounds[tile + 1])]
        for number, (col, row) in enumerate(order):
            ctu = ctus[(col, row)]
            qp_coded = [False]

            def put_qp_delta():
                delta = ctu['qp'] - qp_prev
                if delta < -(26 + qp_offset // 2):
                    delta += 52 + qp_offset
                if delta > 25 + qp_offset // 2:
                    delta -= 52 + qp_offset
                magnitude = abs(delta)
                for b in range(min(magnitude, 5)):
                    cabac.decision('cu_qp_delta_abs', 0 if b == 0 else 1, 1)
                if magnitude < 5:
                    cabac.decision('cu_qp_delta_abs', 0 if magnitude == 0 else 1, 0)
                else:
                    value = magnitude - 5
                    order_k = 0
                    while value >= (1 << order_k):
                        cabac.bypass(1)
                        value -= 1 << order_k
                        order_k += 1
                    cabac.bypass(0)
                    cabac.bypass_bits(value, order_k)
                if magnitude:
                    cabac.bypass(int(delta < 0))
                qp_coded[0] = True

            def coding_unit(x0, y0, log2_size, cu, depth):
                if log2_size == 3:
                    cabac.decision('part_mode', 0, 0 if cu['nxn'] else 1)
                for pu in cu['pus']:
                    cabac.decision('prev_intra_luma_pred_flag', 0, pu['flag'])
                for pu in cu['pus']:
                    if pu['flag']:
                        cabac.bypass(int(pu['mpm_idx'] > 0))
                        if pu['mpm_idx'] > 0:
                            cabac.bypass(int(pu['mpm_idx'] > 1))
                    else:
                        cabac.bypass_bits(pu['rem'], 5)
                if cu['chroma_ipm'] == 4:
                    cabac.decision('intra_chroma_pred_mode', 0, 0)
                else:
                    cabac.decision('intra_chroma_pred_mode', 0, 1)
                    cabac.bypass_bits(cu['chroma_ipm'], 2)

                cbf_chroma = [int(levels is not None) for levels in cu['chroma']]
                cabac.decision('cbf_chroma', 0, cbf_chroma[0])
                cabac.decision('cbf_chroma', 0, cbf_chroma[1])
                for k, pu in enumerate(cu['pus']):
                    cbf = int(cu['luma'][k] is not None)
                    cabac.decision('cbf_luma', 0 if cu['nxn'] else 1, cbf)
                    if (cbf or any(cbf_chroma)) and not qp_coded[0]:
                        put_qp_delta()
                    if cbf:
                        residual_coding(cabac, cu['luma'][k], 2 if cu['nxn'] else log2_size, 0, pu['mode'])
                    if not cu['nxn'] or k == 3:
                        for c in range(2):
                            if cbf_chroma[c]:
                                residual_coding(cabac, cu['chroma'][c], max(2, log2_size - 1), c + 1,
                                                cu['chroma_mode'])
                side = 1 << log2_size
                for j in range(side // 8):
                    for i in range(side // 8):
                        depth_map[(x0 // 8 + i, y0 // 8 + j)] = depth

            def coding_quadtree(x0, y0, log2_size, depth):
                side = 1 << log2_size
                cu = ctu['cus'].get((x0, y0))
                split = ctu['splits'][(x0, y0, side)]
                if x0 + side <= width and y0 + side <= height and log2_size > 3:
                    context = 0
                    if available(x0, x0 - 1, y0) and depth_map[((x0 - 1) // 8, y0 // 8)] > depth:
                        context += 1
                    if available(x0, x0, y0 - 1) and depth_map[(x0 // 8, (y0 - 1) // 8)] > depth:
                        context += 1
                    cabac.decision('split_cu_flag', context, int(split))
                elif split != (log2_size > 3):
                    raise ValueError('CU at (%d,%d) crosses the picture edge' % (x0, y0))
                if not split:
                    coding_unit(x0, y0, log2_size, cu, depth)
                    return
                half = side // 2
                for k in range(4):
                    x1, y1 = x0 + (k % 2) * half, y0 + (k // 2) * half
                    if x1 < width and y1 < height:
                        coding_quadtree(x1, y1, log2_size - 1, depth + 1)

            coding_quadtree(col * 64, row * 64, 6, 0)
            if qp_coded[0]:
                qp_prev = ctu['qp']
            last = number == len(order) - 1
            cabac.terminate(int(last and tile == tiles - 1))
            if last and tile < tiles - 1:
                cabac.terminate(1)
            if last:
                cabac.output.align()
        substreams.append(cabac.output.to_bytes())
    return substreams


def write_stream(dump_name):
    width, height, depth, tiles, pic_qp, beats = read_dump(dump_name)
    ctus = parse_packets(beats, width, height, tiles)
    substreams = slice_data(width, height, tiles, pic_qp, 6 * (depth - 8), ctus)

    header = BitWriter()
    header.put(1, 1)
    header.put(0, 1)
    header.put_ue(0)
    header.put_ue(2)
    header.put_se(0)
    if tiles > 1:
        sizes = [len(substream) for substream in substreams[:-1]]
        length = max(size.bit_length() for size in sizes)
        header.put_ue(tiles - 1)
        header.put_ue(length - 1)
        for size in sizes:
            header.put(size - 1, length)
    header.trailing_bits()
    stream = parameter_sets(width, height, depth, tiles, pic_qp)
    stream += nal_unit(19, header.to_bytes() + b''.join(substreams))
    return stream, width, height, depth


# =============================================================================
# Check
# =============================================================================


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    stream, width, height, depth = write_stream(sys.argv[1])
    expected = open(sys.argv[2], 'rb').read()
    with tempfile.TemporaryDirectory() as folder:
        stream_name = sys.argv[3] if len(sys.argv) > 3 else folder + '/stream.hevc'
        open(stream_name, 'wb').write(stream)
        pixel_format = 'yuv420p10le' if depth > 8 else 'yuv420p'
        decoded_name = folder + '/decoded.yuv'
        result = subprocess.run(['ffmpeg', '-v', 'error', '-threads', '1', '-y', '-i', stream_name,
                                 '-f', 'rawvideo', '-pix_fmt', pixel_format, decoded_name],
                                capture_output=True, text=True)
        if result.returncode != 0 or result.stderr:
            sys.exit('%s: ffmpeg failed: %s' % (sys.argv[1], result.stderr.strip()))
        decoded = open(decoded_name, 'rb').read()

    width_bytes = 2 if depth > 8 else 1
    if len(decoded) != len(expected):
        sys.exit('%s: %d decoded bytes, expected %d' % (sys.argv[1], len(decoded), len(expected)))
    errors = [i for i in range(0, len(expected), width_bytes)
              if decoded[i:i + width_bytes] != expected[i:i + width_bytes]]
    if errors:
        sys.exit('%s: %d samples differ, first at sample %d' % (sys.argv[1], len(errors), errors[0] // width_bytes))
    print('%s: %dx%d %d-bit decoded by ffmpeg, matches' % (sys.argv[1], width, height, depth))


if __name__ == '__main__':
    main()
