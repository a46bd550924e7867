#!/usr/bin/env python3
"""Transaction-level model of the Tadcaster-NPU: descriptors in, tensors out."""

import argparse
import importlib.util
import os
import sys

import numpy as np

# Builds
BUILDS = {
    "large": {"channels": 32, "spm_bytes": 524288},
    "small": {"channels": 16, "spm_bytes": 131072},
}
STAGE_LATENCY = 8
ID_VALUE = 0x54414430

# Memory behind m_axi as the testbench places it
DRAM_BASE = 0x40_0000_0000
DRAM_BYTES = 4 << 20
BEAT = 16

# Job types and formats
OP_GEMM, OP_CONV, OP_DWCONV, OP_ELTWISE, OP_COPY = 1, 2, 3, 4, 5
INT4, INT8, E4M3, E5M2, BF16, FP16, INT32, FP32 = range(8)
INT_IN = (INT4, INT8)
FLOAT_IN = (E4M3, E5M2, BF16, FP16)
INT_OUT = (INT4, INT8, INT32)
FLOAT_OUT = (E4M3, E5M2, BF16, FP16, FP32)
ACT_NONE, ACT_RELU, ACT_CLAMP = 0, 1, 2
EW_ADD, EW_SUB, EW_MUL, EW_MAX, EW_MIN = range(5)

# Job types and formats that this release builds
BUILT_OPS = (OP_GEMM, OP_CONV, OP_DWCONV, OP_COPY)
BUILT_FORMATS = (INT4, INT8, INT32) + FLOAT_OUT

# Float element layout: exponent bits, mantissa bits, bias
FLOAT_LAYOUT = {E4M3: (4, 3, 7), E5M2: (5, 2, 15), BF16: (8, 7, 127), FP16: (5, 10, 15),
                FP32: (8, 23, 127)}

# Conversion codes: largest finite, infinity (None for E4M3), canonical NaN
FLOAT_CODES = {
    BF16: (0x7F7F, 0x7F80, 0x7FC0),
    FP16: (0x7BFF, 0x7C00, 0x7E00),
    E4M3: (0x7E, None, 0x7F),
    E5M2: (0x7B, 0x7C, 0x7E),
    FP32: (0x7F7FFFFF, 0x7F800000, 0x7FC00000),
}
FP32_NAN = 0x7FC00000

# Causes
CAUSES = [
    "NONE", "OPCODE", "FORMAT", "ALIGN", "RANGE", "SHAPE", "UNSUPPORTED",
    "RD_SLVERR", "RD_DECERR", "WR_SLVERR", "WR_DECERR", "ECC_UE", "RESIDUE",
    "TRANSPORT", "LOCKSTEP", "ABORT", "DESC_RD", "WATCHDOG",
]
CAUSE = {name: code for code, name in enumerate(CAUSES)}
RESP_SLVERR, RESP_DECERR = 2, 3

# CSR map
CSR = {
    "ID": 0x000, "BUILD": 0x004, "CTRL": 0x008, "STATUS": 0x00C,
    "RING_BASE_LO": 0x010, "RING_BASE_HI": 0x014, "RING_SIZE": 0x018,
    "RING_HEAD": 0x01C, "RING_TAIL": 0x020, "IRQ_STATUS": 0x024,
    "IRQ_ENABLE": 0x028, "LAST_JOB": 0x02C, "ERR_INFO": 0x030,
    "ERR_ADDR_LO": 0x034, "ERR_ADDR_HI": 0x038, "ERR_DETAIL": 0x03C,
    "ALARM": 0x040, "LAST_CAUSE": 0x044, "SELFTEST_FIRED": 0x048, "INJ_CTRL": 0x050,
    "INJ_ADDR": 0x054, "SCRUB_CTRL": 0x058, "SCRUB_ROW": 0x05C, "SCRUB_SWEEPS": 0x060,
    "SCRUB_UE": 0x064, "CNT_BASE": 0x100,
}
CTRL_ENABLE, CTRL_ABORT, CTRL_RESUME, CTRL_SKIP, CTRL_SELFTEST, CTRL_CNTCLR = 1, 2, 4, 8, 16, 32
ST_IDLE, ST_BUSY, ST_HALTED, ST_FATAL, ST_FILLED = 1, 2, 4, 8, 16
ST_STDONE, ST_STPASS, ST_ABORTING, ST_DRAINED = 32, 64, 128, 256
IRQ_DONE, IRQ_ERROR, IRQ_ALARM_CE, IRQ_ALARM_UE, IRQ_FATAL, IRQ_STDONE = 1, 2, 4, 8, 16, 32
IRQ_SCRUB_UE = 64
ALM_CE, ALM_UE, ALM_ECC_CE, ALM_ECC_UE = 1 << 0, 1 << 1, 1 << 8, 1 << 9
ALM_RESIDUE, ALM_TRANSPORT, ALM_LOCKSTEP, ALM_SELFTEST, ALM_WATCHDOG = (1 << b for b in range(10, 15))
ALM_SCRUB_UE = 1 << 15
ERRI_VALID, ERRI_OVERFLOW = 1 << 8, 1 << 9

# SELFTEST_FIRED bits, and those the self-test reaches in this release
FIRED = {"ARRAY_INT": 1, "ACC": 2, "PPU": 4, "ARRAY_FP": 8, "DMA_RD": 16, "DMA_WR": 32,
         "LOCK_CMD": 64, "LOCK_DMA": 128, "ELEM": 256}
FIRED_REACHED = (FIRED["ARRAY_INT"] | FIRED["ACC"] | FIRED["PPU"] | FIRED["ARRAY_FP"]
                 | FIRED["DMA_RD"] | FIRED["DMA_WR"] | FIRED["LOCK_CMD"] | FIRED["LOCK_DMA"] | FIRED["ELEM"])
COUNTERS = [
    "BUSY", "ROWS", "MAC_ACTIVE", "STALL_A", "STALL_B", "STALL_PARAM",
    "STALL_SPACING", "STALL_CREDIT", "DMA_RD_BYTES", "DMA_WR_BYTES", "JOBS",
    "ECC_CE", "ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP",
    "SCRUB_READS", "SCRUB_CE", "SCRUB_UE",
]

# Background scrub
BUILD_SCRUB = 1 << 28
SCRUB_TURN = 4
SCRUB_UE_ENTRIES = 8
SCRUB_UE_FULL, SCRUB_UE_VALID = 1 << 30, 1 << 31

# Testbench actions: opcode and up to four 32-bit arguments
ACTIONS = {
    "END": 0, "WR": 1, "RD": 2, "POLL": 3, "WAIT": 4, "WAITIRQ": 5,
    "IRQPIN": 6, "ALARMS": 7, "MEMCFG": 8, "ERRRANGE": 9, "ERRCLR": 10,
    "DOORBELL": 11, "RESET": 12, "CHKERRADDR": 13, "WAITARID": 14,
    "RACE": 15, "MEMCHK": 16, "CNT": 17, "MEASURE": 18, "RDNZ": 19,
    "DESCOUT": 20, "NOTE": 21, "MEMBUSY": 22, "HOLDCOV": 23, "WRBURSTS": 24,
    "FAULT": 25, "FAULTOFF": 26, "WAITEV": 27, "RDSET": 28, "STWAIT": 29, "MEMIDLE": 30,
    "ZEROSTRB": 31, "RATE": 32, "SKIPIF": 40, "WRAT": 41, "WEARLY": 42,
    "CNTKEEP": 43, "CNTREL": 44, "EVCLR": 45, "EVCHK": 46, "COVER": 47, "BLOST": 48,
    "MARK": 49, "RDAT": 50, "SPMFLIP": 51, "SPMPEEK": 52, "MEMHOLD": 53, "AXICNT": 54,
    "DRAMWR": 55, "RDWIN": 56,
}

# Fault sites of the testbench (dv/tb/tb_faults.sv) and how they are driven
SITES = {
    "cmd_state": 0, "dma_state": 1, "dma_wbeat": 2, "opf_a_addr": 3, "acc_addr": 4,
    "wb_addr": 5, "acc_alm_residue": 6, "st_blind": 7, "st_blind_ppu": 8,
    "st_blind_dma": 9, "dma_wready": 10, "st_blind_fp": 11, "st_blind_lock": 12,
    "elem_prod": 13, "lane_wr_word": 14,
    "opf_issue_idx": 15, "opf_b_addr": 16, "st_blind_elem": 17, "acc_rd_addr": 18,
    "acc_wr_en": 19, "elem_take_m": 20, "elem_seed": 21, "ppu_pix": 22,
    "opf_cmdq_c_base": 23, "stage_valid": 24, "skew_bsel": 25, "lane_base": 26,
    "lane_wsel": 27, "ppu_loc": 28, "cmd_job_open": 29, "cmd_fetch_owed": 30,
    "cmd_end_ready": 31, "st_blind_acc": 32, "st_blind_dma_rd": 33, "st_blind_lock_dma": 34,
    "st_blind_elem_word": 35, "st_blind_elem_byte": 36, "st_blind_elem_weight": 37,
    "st_blind_elem_seed": 38, "st_blind_elem_diff": 39, "st_blind_elem_sum": 40,
    "st_blind_weight_word": 41, "acc_wr_sel": 50, "acc_side": 51,
    "acc_wr_row": 60, "acc_rd_sel": 61, "chk_c_line": 70, "lane_row_res": 71,
    "alm_transport": 72, "scrub_wb_line": 80,
}
FAULT_MODES = {"upset": 0, "flip": 1, "ones": 2, "zeros": 3}
# Events that a fault can wait for in the background
TRIGGERS = {
    "desc_req": 1, "desc_ar": 2, "aborting": 3, "drain_idle": 4, "report": 5,
    "cmdq_push1": 6, "stage3_row": 7, "lane_row": 8, "ppu_row3": 9,
    "acc_write": 20, "acc_read": 21, "spm_ue": 22, "acc_ue": 23, "residue": 24,
    "transport": 25, "lockstep": 26,
}
# Safety events that the testbench's event monitor tells apart at the inputs of tad_safe
SAFETY_EVENTS = {"spm_ue": 1, "acc_ue": 2, "residue": 4, "transport": 8, "lockstep": 16}
EVENTS = {"wbeat": 1, "bresp": 2, "desc": 3, "counter": 4, "rerr": 5, "berr": 6}
# Handshakes at m_axi that the testbench counts: AR by ID, AW and W
AXI_COUNTS = {"ar_data": 0, "ar_desc": 1, "aw": 16, "w": 17}

# Alarm bits that each uncorrectable cause sets besides ALARM.UE
CAUSE_ALARMS = {
    "ECC_UE": ALM_ECC_UE, "RESIDUE": ALM_RESIDUE, "TRANSPORT": ALM_TRANSPORT,
    "LOCKSTEP": ALM_LOCKSTEP, "WATCHDOG": ALM_WATCHDOG,
}
NO_LIMIT = 0xFFFFFFFF


# Scratchpad (72,64) code: data columns, then the address fold of each word address bit.
# We read "lexicographic order" as the order of the bit-index triples (0,1,2),
# (0,1,3), ... and the eight rotations of 0x1F as rotations to the left.
SPM_DATA_COLUMNS = [(1 << i) | (1 << j) | (1 << k)
                    for i in range(8) for j in range(i + 1, 8) for k in range(j + 1, 8)]
SPM_DATA_COLUMNS += [((0x1F << r) | (0x1F >> (8 - r))) & 0xFF for r in range(8)]
SPM_FOLD_COLUMNS = [c for c in range(0x80, 0x100) if bin(c).count("1") == 4]


def spm_check_bits(data, word):
    """Check bits 71:64 of a clean code word holding data at a word address."""
    check = 0
    for bit, column in enumerate(SPM_DATA_COLUMNS):
        if data >> bit & 1:
            check ^= column
    for bit, column in enumerate(SPM_FOLD_COLUMNS):
        if word >> bit & 1:
            check ^= column
    return check


def ceil_div(a, b):
    return -(-a // b)


def region_span(*steps):
    """Bytes of a resident region from (count, stride) steps and the size of
    its last element. RANGE takes a count of zero as one."""
    *steps, last = steps
    return sum((max(count, 1) - 1) * stride for count, stride in steps) + last


def round_up(a, b):
    return ceil_div(a, b) * b


# Descriptor fields: name -> (bit position in the 1024-bit descriptor, width)
FIELDS = {
    "opcode": (0, 8), "irq": (8, 1), "tag": (16, 16),
    "afmt": (32, 4), "bfmt": (36, 4), "ofmt": (40, 4),
    "asigned": (44, 1), "bsigned": (45, 1), "osigned": (46, 1),
    "fsat": (47, 1), "act": (48, 2), "ewop": (52, 3),
    "a_addr": (64, 40), "a_res": (104, 1),
    "b_addr": (128, 40), "b_res": (168, 1),
    "c_addr": (192, 40), "c_res": (232, 1),
    "in_h": (256, 16), "in_w": (272, 16), "in_c": (288, 16),
    "out_c": (304, 16), "out_h": (320, 16), "out_w": (336, 16),
    "kh": (352, 4), "kw": (356, 4), "sh": (360, 4), "sw": (364, 4),
    "dh": (368, 4), "dw": (372, 4), "pt": (376, 4), "pl": (380, 4),
    "pb": (384, 4), "pr": (388, 4), "padv": (392, 8), "tile": (400, 9),
    "a_pix": (416, 32), "a_line": (448, 32),
    "c_pix": (480, 32), "c_line": (512, 32),
    "a_stg": (544, 20), "a_slot": (576, 20),
    "b_stg": (608, 20), "b_slot": (640, 20),
    "c_stg": (672, 20), "c_slot": (704, 20),
    "ozp": (736, 8), "cmin": (752, 8), "cmax": (760, 8),
    "ew_sa": (768, 16), "ew_sb": (784, 16),
    "ew_za": (800, 8), "ew_zb": (808, 8), "ew_sh": (816, 8),
    "cpy_len": (832, 24), "cpy_lines": (864, 16), "cpy_planes": (880, 16),
    "brun": (896, 16),
}


class Descriptor:
    def __init__(self, **fields):
        self.f = {name: 0 for name in FIELDS}
        for name, value in fields.items():
            self.set(name, value)

    def set(self, name, value):
        if name not in FIELDS:
            raise KeyError(name)
        width = FIELDS[name][1]
        self.f[name] = int(value) & ((1 << width) - 1)

    def __getattr__(self, name):
        if name != "f" and name in FIELDS:
            return self.f[name]
        raise AttributeError(name)

    def pack(self):
        bits = 0
        for name, (lsb, width) in FIELDS.items():
            bits |= (self.f[name] & ((1 << width) - 1)) << lsb
        return bits.to_bytes(128, "little")


# Element codecs
def element_bits(fmt):
    return {INT4: 4, INT8: 8, E4M3: 8, E5M2: 8, BF16: 16, FP16: 16, INT32: 32, FP32: 32}[fmt]


def decode_int(raw, fmt, signed, count):
    """Unpack count elements of an INT4 or INT8 byte string."""
    raw = np.asarray(raw, dtype=np.uint8)
    if fmt == INT8:
        vals = raw[:count].astype(np.int64)
        if signed:
            vals = np.where(vals > 127, vals - 256, vals)
        return vals
    nib = np.empty(raw.size * 2, dtype=np.int64)
    nib[0::2] = raw & 0xF
    nib[1::2] = raw >> 4
    vals = nib[:count]
    if signed:
        vals = np.where(vals > 7, vals - 16, vals)
    return vals


def encode_int(vals, fmt):
    vals = np.asarray(vals, dtype=np.int64)
    if fmt == INT8:
        return (vals & 0xFF).astype(np.uint8)
    if fmt == INT32:
        return (vals & 0xFFFFFFFF).astype("<u4").view(np.uint8)
    nib = (vals & 0xF).astype(np.uint8)
    if nib.size % 2:
        nib = np.append(nib, np.uint8(0))
    return (nib[0::2] | (nib[1::2] << 4)).astype(np.uint8)


def decode_codes(raw, fmt, count, total):
    """Float element codes of a byte string: count valid, zero up to total."""
    raw = np.asarray(raw, dtype=np.uint8)
    if element_bits(fmt) == 16:
        codes = raw[:2 * (raw.size // 2)].view("<u2").astype(np.int64)
    else:
        codes = raw.astype(np.int64)
    out = np.zeros(total, dtype=np.int64)
    out[:count] = codes[:count]
    return out


def encode_elems(vals, fmt):
    """Bytes of integer values or float codes."""
    if fmt in INT_IN or fmt == INT32:
        return encode_int(vals, fmt)
    dtype = {8: np.uint8, 16: "<u2", 32: "<u4"}[element_bits(fmt)]
    return np.asarray(vals, dtype=np.int64).astype(dtype).view(np.uint8)


def int_range(fmt, signed):
    bits = element_bits(fmt)
    if signed:
        return -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return 0, (1 << bits) - 1


def wrap32(x):
    x = np.asarray(x, dtype=np.int64) & 0xFFFFFFFF
    return np.where(x >= 1 << 31, x - (1 << 32), x)


def as_byte(value, signed):
    value &= 0xFF
    return value - 256 if signed and value > 127 else value


def pad_element(d):
    """Pad value of one input element: INT4 takes bits 3:0 of the field."""
    if d.afmt == INT8:
        return as_byte(d.padv, d.asigned)
    nibble = d.padv & 0xF
    return nibble - 16 if d.asigned and nibble > 7 else nibble


def chunk_bytes(channels, fmt):
    """Bytes of one padded pixel: channels in 32-byte chunks."""
    return 32 * ceil_div(channels * element_bits(fmt), 256)


def requantize(x, scale, shift, d):
    """Integer post-processing of INT32 sums x (pixels by channels)."""
    x = np.asarray(x, dtype=np.int64)
    if d.ofmt == INT32:
        if d.act == ACT_RELU:
            x = np.maximum(x, 0)
        return x
    shift = np.minimum(shift, 47)
    signed = bool(d.osigned)
    zp = as_byte(d.ozp, signed)
    lo, hi = int_range(d.ofmt, signed)
    prod = x * scale[None, :]
    rnd = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
    y = np.right_shift(prod + rnd[None, :], shift[None, :]) + zp
    y = np.clip(y, lo, hi)
    if d.act == ACT_RELU:
        y = np.maximum(y, zp)
    elif d.act == ACT_CLAMP:
        y = np.minimum(np.maximum(y, as_byte(d.cmin, signed)), as_byte(d.cmax, signed))
    return y


class JobError(Exception):
    def __init__(self, cause, addr=None, detail=None, kind=None):
        super().__init__(CAUSES[cause])
        self.cause = cause
        self.addr = addr
        self.detail = detail
        self.kind = kind


class Engine:
    """Memory state and job execution."""

    def __init__(self, build):
        self.build = build
        self.channels = BUILDS[build]["channels"]
        self.spm_bytes = BUILDS[build]["spm_bytes"]
        self.dram = np.zeros(DRAM_BYTES, dtype=np.uint8)
        self.dram_undef = np.zeros(DRAM_BYTES, dtype=bool)
        self.spm = np.zeros(self.spm_bytes, dtype=np.uint8)
        self.spm_undef = np.zeros(self.spm_bytes, dtype=bool)
        self.spm_poison = set()
        self.acc_poison = False
        self.rd_errors = []
        self.wr_errors = []
        self.rd_windows = []
        self.inj = None
        self.events = []
        # code bits flipped by the testbench, and the scrub's table of reported words
        self.spm_flips = {}
        self.scrub_table = []

    # memory access
    def _space(self, addr, resident, nbytes):
        if resident:
            if addr + nbytes > self.spm_bytes:
                raise ValueError("scratchpad access out of range")
            return self.spm, self.spm_undef, addr
        offset = addr - DRAM_BASE
        if offset < 0 or offset + nbytes > DRAM_BYTES:
            raise ValueError("DRAM access out of range: %x" % addr)
        return self.dram, self.dram_undef, offset

    def read(self, addr, nbytes, resident):
        mem, undef, off = self._space(addr, resident, nbytes)
        return mem[off:off + nbytes].copy(), undef[off:off + nbytes].copy()

    def write(self, addr, data, resident, undef=None):
        data = np.asarray(data, dtype=np.uint8)
        mem, mask, off = self._space(addr, resident, data.size)
        mem[off:off + data.size] = data
        mask[off:off + data.size] = False if undef is None else undef
        if resident:
            self._spm_written(addr, data.size)

    def mark_undef(self, addr, nbytes, resident):
        mem, mask, off = self._space(addr, resident, nbytes)
        mask[off:off + nbytes] = True

    def _spm_written(self, addr, nbytes):
        """Writes clear poisoned words and take a pending injection."""
        first, last = addr >> 3, (addr + nbytes - 1) >> 3
        for word in list(self.spm_poison):
            if first <= word <= last:
                self.spm_poison.discard(word)
        for word in list(self.spm_flips):
            if first <= word <= last:
                del self.spm_flips[word]
        self.scrub_table = [word for word in self.scrub_table if not first <= word <= last]
        inj = self.inj
        if inj and not inj["target"] and first <= inj["addr"] >> 3 <= last:
            if inj["double"]:
                self.spm_poison.add(inj["addr"] >> 3)
            else:
                self.events.append("ce")
            self.inj = None

    # descriptor checks
    def out_pixel_bytes(self, d):
        groups = ceil_div(d.out_c, self.channels)
        size_bits = element_bits(d.ofmt) if d.ofmt in INT_OUT + FLOAT_OUT else 32
        return round_up(groups * self.channels * size_bits // 8, 32)

    def geometry(self, d):
        """Shape of a GEMM, CONV or DWCONV job."""
        if d.opcode == OP_ELTWISE:
            return self.eltwise_geometry(d)
        g = {}
        if d.opcode == OP_GEMM:
            g.update(in_h=d.in_h, in_w=1, out_h=d.in_h, out_w=1, kh=1, kw=1,
                     sh=1, sw=1, dh=1, dw=1, pt=0, pl=0, pb=0, pr=0)
        else:
            g.update(in_h=d.in_h, in_w=d.in_w, out_h=d.out_h, out_w=d.out_w,
                     kh=d.kh, kw=d.kw, sh=d.sh, sw=d.sw, dh=d.dh, dw=d.dw,
                     pt=d.pt, pl=d.pl, pb=d.pb, pr=d.pr)
        g["in_c"] = d.in_c
        g["out_c"] = d.in_c if d.opcode == OP_DWCONV else d.out_c
        fmt = d.afmt if d.afmt in INT_IN + FLOAT_IN else INT8
        g["a_pixel"] = chunk_bytes(d.in_c, fmt)
        g["chunks"] = g["a_pixel"] // 32
        g["groups"] = ceil_div(g["out_c"], self.channels)
        if d.opcode == OP_DWCONV:
            # one 32-byte weight row per channel and one pass per kernel tap
            g["kb"] = 32
            g["passes"] = g["kh"] * g["kw"]
        else:
            g["kb"] = g["kh"] * g["kw"] * g["a_pixel"]
            g["passes"] = g["kh"] * g["kw"] * g["chunks"]
        g["params"] = self.channels * 8
        g["group_bytes"] = self.channels * g["kb"] + g["params"]
        g["out_pixel"] = self.out_pixel_bytes(d)
        # the tile is the smaller of the tile field and the output height
        g["tile_rows"] = min(d.tile, g["out_h"])
        g["tile_pixels"] = g["tile_rows"] * g["out_w"]
        return g

    def check(self, d):
        """Returns the cause of the first failing check, or zero."""
        op = d.opcode
        if op not in (OP_GEMM, OP_CONV, OP_DWCONV, OP_ELTWISE, OP_COPY):
            return CAUSE["OPCODE"]
        if op == OP_ELTWISE:
            return self.check_eltwise(d)
        if op not in BUILT_OPS:
            return CAUSE["UNSUPPORTED"]

        if op != OP_COPY:
            fa, fb, fo = d.afmt, d.bfmt, d.ofmt
            if op in (OP_DWCONV, OP_ELTWISE):
                pair = fa == fb == INT8
            else:
                pair = fa == fb and (fa in INT_IN or fa in FLOAT_IN)
            if not pair:
                return CAUSE["FORMAT"]
            if fa in INT_IN and fo not in INT_OUT:
                return CAUSE["FORMAT"]
            if fa in FLOAT_IN and fo not in FLOAT_OUT:
                return CAUSE["FORMAT"]

        # alignment
        items = []
        if op == OP_COPY:
            items += [(d.a_addr, d.a_res), (d.c_addr, d.c_res),
                      (d.a_pix, d.a_res), (d.a_line, d.a_res),
                      (d.c_pix, d.c_res), (d.c_line, d.c_res)]
            if d.cpy_len % 16:
                return CAUSE["ALIGN"]
        else:
            items += [(d.a_addr, d.a_res), (d.c_addr, d.c_res),
                      (d.a_pix, d.a_res), (d.c_pix, d.c_res)]
            if op != OP_GEMM:
                items += [(d.a_line, d.a_res), (d.c_line, d.c_res)]
            items.append((d.b_addr, d.b_res))
            for res, stg, slot in ((d.a_res, d.a_stg, d.a_slot), (d.b_res, d.b_stg, d.b_slot),
                                   (d.c_res, d.c_stg, d.c_slot)):
                if not res:
                    items += [(stg, 1), (slot, 1)]
        for value, resident in items:
            if value % (32 if resident else 16):
                return CAUSE["ALIGN"]

        # range
        if op == OP_COPY:
            for res, addr, line, plane in ((d.a_res, d.a_addr, d.a_pix, d.a_line),
                                           (d.c_res, d.c_addr, d.c_pix, d.c_line)):
                if res:
                    end = addr + region_span((d.cpy_planes, plane), (d.cpy_lines, line), d.cpy_len)
                    if end > self.spm_bytes:
                        return CAUSE["RANGE"]
        else:
            g = self.geometry(d)
            regions = self.resident_regions(d, g)
            for res, stg, slot in ((d.a_res, d.a_stg, d.a_slot), (d.b_res, d.b_stg, d.b_slot),
                                   (d.c_res, d.c_stg, d.c_slot)):
                if not res:
                    regions.append((stg, 2 * slot))
            for base, size in regions:
                if base + size > self.spm_bytes:
                    return CAUSE["RANGE"]

        # shape
        if op == OP_COPY:
            if 0 in (d.cpy_len, d.cpy_lines, d.cpy_planes):
                return CAUSE["SHAPE"]
        else:
            g = self.geometry(d)
            sizes = [g["in_h"], g["in_w"], g["in_c"], g["out_c"], g["out_h"], g["out_w"],
                     g["kh"], g["kw"], g["sh"], g["sw"], g["dh"], g["dw"], d.tile]
            if 0 in sizes:
                return CAUSE["SHAPE"]
            if op == OP_DWCONV and self.dw_shape_fails(d):
                return CAUSE["SHAPE"]
            if d.tile > 256 or g["tile_pixels"] > 256:
                return CAUSE["SHAPE"]
            if (g["out_h"] - 1) * g["sh"] + (g["kh"] - 1) * g["dh"] + 1 > g["in_h"] + g["pt"] + g["pb"]:
                return CAUSE["SHAPE"]
            if (g["out_w"] - 1) * g["sw"] + (g["kw"] - 1) * g["dw"] + 1 > g["in_w"] + g["pl"] + g["pr"]:
                return CAUSE["SHAPE"]
            slots = self.slot_needs(d, g)
            for res, slot, need in ((d.a_res, d.a_slot, slots["a"]), (d.b_res, d.b_slot, slots["b"]),
                                    (d.c_res, d.c_slot, slots["c"])):
                if not res and slot < need:
                    return CAUSE["SHAPE"]
            if not d.c_res and d.c_pix != g["out_pixel"]:
                return CAUSE["SHAPE"]

        # unsupported
        if op == OP_COPY:
            if d.a_res == d.c_res:
                return CAUSE["UNSUPPORTED"]
        elif d.afmt not in BUILT_FORMATS or d.ofmt not in BUILT_FORMATS:
            return CAUSE["UNSUPPORTED"]
        return 0

    def slot_needs(self, d, g):
        if d.opcode == OP_ELTWISE:
            return self.eltwise_slot_needs(d, g)
        if d.opcode == OP_GEMM:
            band_rows = min(g["tile_rows"], g["in_h"])
            a_need = band_rows * g["a_pixel"]
        else:
            band_rows = min((g["tile_rows"] - 1) * g["sh"] + (g["kh"] - 1) * g["dh"] + 1, g["in_h"])
            a_need = band_rows * g["in_w"] * g["a_pixel"]
        run = d.brun if d.brun else g["passes"]
        run = min(run, g["passes"])
        b_need = self.channels * 32 * run + g["params"]
        if d.opcode == OP_DWCONV:
            # a depthwise B slot holds one whole group, never a K run
            b_need = g["group_bytes"]
        c_need = g["tile_pixels"] * g["out_pixel"]
        return {"a": a_need, "b": b_need, "c": c_need}

    def resident_regions(self, d, g):
        regions = []
        if d.a_res:
            line = d.a_line if d.opcode != OP_GEMM else d.a_pix
            regions.append((d.a_addr, region_span((g["in_h"], line), (g["in_w"], d.a_pix),
                                                  g["a_pixel"])))
        if d.b_res:
            regions.append((d.b_addr, g["groups"] * g["group_bytes"]))
        if d.c_res:
            line = d.c_line if d.opcode != OP_GEMM else d.c_pix
            regions.append((d.c_addr, region_span((g["out_h"], line), (g["out_w"], d.c_pix),
                                                  g["out_pixel"])))
        return regions

    # transfers as seen by error injection
    def _axi_check(self, reads, writes):
        if self.rd_windows:
            for addr, size in reads:
                if not any(lo <= addr and addr + size <= hi for lo, hi in self.rd_windows):
                    return JobError(CAUSE["RD_DECERR"], kind="rd", detail=RESP_DECERR)
        for ranges, regions, kind in ((self.rd_errors, reads, "rd"), (self.wr_errors, writes, "wr")):
            for lo, hi, resp in ranges:
                for addr, size in regions:
                    if addr < hi and lo < addr + size:
                        if kind == "rd":
                            cause = CAUSE["RD_SLVERR"] if resp == RESP_SLVERR else CAUSE["RD_DECERR"]
                        else:
                            cause = CAUSE["WR_SLVERR"] if resp == RESP_SLVERR else CAUSE["WR_DECERR"]
                        return JobError(cause, kind=kind, detail=resp)
        return None

    def run(self, d):
        """Runs one job. Returns (cause, error or None)."""
        cause = self.check(d)
        if cause:
            return cause, JobError(cause, kind="desc")
        handler = {OP_GEMM: self.job_conv, OP_CONV: self.job_conv,
                   OP_DWCONV: self.job_dwconv, OP_ELTWISE: self.job_eltwise,
                   OP_COPY: self.job_copy}[d.opcode]
        return handler(d)

    def _fail_outputs(self, outputs):
        for addr, size, resident in outputs:
            self.mark_undef(addr, size, resident)

    # COPY
    def copy_plan(self, d):
        src, dst = [], []
        for plane in range(d.cpy_planes):
            for line in range(d.cpy_lines):
                src.append(d.a_addr + plane * d.a_line + line * d.a_pix)
                dst.append(d.c_addr + plane * d.c_line + line * d.c_pix)
        return src, dst

    def job_copy(self, d):
        src, dst = self.copy_plan(d)
        reads = [(a, d.cpy_len) for a in src] if not d.a_res else []
        writes = [(a, d.cpy_len) for a in dst] if not d.c_res else []
        outputs = [(a, d.cpy_len, d.c_res) for a in dst]
        error = self._axi_check(reads, writes)
        if error is None and d.a_res:
            error = self._ue_check([(a, d.cpy_len) for a in src])
        if error:
            self._fail_outputs(outputs)
            return error.cause, error
        lines = [self.read(a, d.cpy_len, d.a_res) for a in src]
        for addr, (data, undef) in zip(dst, lines):
            self.write(addr, data, d.c_res, undef)
        return 0, None

    def _ue_check(self, regions):
        for addr, size in regions:
            for word in sorted(self.spm_poison):
                if addr <= word * 8 < addr + size:
                    return JobError(CAUSE["ECC_UE"], addr=word * 8, kind="ecc")
        return None

    # GEMM and CONV
    def load_weights(self, d, g):
        ch = self.channels
        fmt = d.bfmt
        taps = g["kh"] * g["kw"]
        raw, undef = self.read(d.b_addr, g["groups"] * g["group_bytes"], d.b_res)
        weights = np.zeros((g["groups"] * ch, taps, g["in_c"]), dtype=np.int64)
        bias = np.zeros(g["groups"] * ch, dtype=np.int64)
        scale = np.zeros(g["groups"] * ch, dtype=np.int64)
        shift = np.zeros(g["groups"] * ch, dtype=np.int64)
        bad = False
        for group in range(g["groups"]):
            base = group * g["group_bytes"]
            for j in range(ch):
                n = group * ch + j
                off = base + j * g["kb"]
                for tap in range(taps):
                    piece = raw[off + tap * g["a_pixel"]: off + (tap + 1) * g["a_pixel"]]
                    weights[n, tap] = decode_int(piece, fmt, d.bsigned, g["in_c"])
                    if n < g["out_c"]:
                        span = ceil_div(g["in_c"] * element_bits(fmt), 8)
                        bad |= undef[off + tap * g["a_pixel"]: off + tap * g["a_pixel"] + span].any()
                poff = base + ch * g["kb"] + j * 8
                param = raw[poff:poff + 8]
                bias[n] = int.from_bytes(bytes(param[0:4]), "little", signed=True)
                scale[n] = int.from_bytes(bytes(param[4:6]), "little")
                shift[n] = param[6] & 0x3F
                if n < g["out_c"]:
                    bad |= undef[poff:poff + 7].any()
        return weights, bias, scale, shift, bad

    def load_activations(self, d, g):
        fmt = d.afmt
        line = d.a_line if d.opcode != OP_GEMM else d.a_pix
        acts = np.zeros((g["in_h"], g["in_w"], g["in_c"]), dtype=np.int64)
        bad = False
        span = ceil_div(g["in_c"] * element_bits(fmt), 8)
        for ih in range(g["in_h"]):
            for iw in range(g["in_w"]):
                addr = d.a_addr + ih * line + iw * d.a_pix
                raw, undef = self.read(addr, g["a_pixel"], d.a_res)
                acts[ih, iw] = decode_int(raw, fmt, d.asigned, g["in_c"])
                bad |= undef[:span].any()
        return acts, bad

    def a_regions(self, d, g):
        line = d.a_line if d.opcode != OP_GEMM else d.a_pix
        return [(d.a_addr + ih * line + iw * d.a_pix, g["a_pixel"])
                for ih in range(g["in_h"]) for iw in range(g["in_w"])]

    def c_regions(self, d, g):
        line = d.c_line if d.opcode != OP_GEMM else d.c_pix
        return [(d.c_addr + oh * line + ow * d.c_pix, g["out_pixel"])
                for oh in range(g["out_h"]) for ow in range(g["out_w"])]

    def staging(self, d):
        regions = []
        for res, stg, slot in ((d.a_res, d.a_stg, d.a_slot), (d.b_res, d.b_stg, d.b_slot),
                               (d.c_res, d.c_stg, d.c_slot)):
            if not res:
                regions.append((stg, 2 * slot))
        return regions

    def _job_faults(self, d, g, reads_spm):
        """Injected faults seen by a job: AXI errors, ECC events."""
        reads = []
        if not d.a_res:
            reads += self.a_regions(d, g)
        if not d.b_res:
            reads.append((d.b_addr, g["groups"] * g["group_bytes"]))
        writes = [] if d.c_res else self.c_regions(d, g)
        error = self._axi_check(reads, writes)
        if error:
            return error

        # staging slots are written before they are read
        for addr, size in self.staging(d):
            self._spm_written(addr, size)
        error = self._ue_check(reads_spm)
        if error:
            return error

        inj = self.inj
        if inj and inj["target"] and g["passes"] > 1:
            row, channel = inj["addr"] & 0xFF, (inj["addr"] >> 8) & 0xFF
            rows = min(g["tile_pixels"], g["out_h"] * g["out_w"])
            if row < rows and channel < self.channels:
                self.inj = None
                if inj["double"]:
                    return JobError(CAUSE["ECC_UE"], addr=row | channel << 8, kind="ecc")
                self.events.append("ce")
        return None

    def job_conv(self, d):
        g = self.geometry(d)
        reads_spm = self.staging(d)
        if d.a_res:
            reads_spm += self.a_regions(d, g)
        if d.b_res:
            reads_spm.append((d.b_addr, g["groups"] * g["group_bytes"]))
        outputs = [(a, s, d.c_res) for a, s in self.c_regions(d, g)]
        staging = self.staging(d)
        error = self._job_faults(d, g, reads_spm)
        if error:
            self._fail_outputs(outputs)
            for addr, size in staging:
                self.mark_undef(addr, size, True)
            return error.cause, error

        if d.afmt in FLOAT_IN:
            values, bad = self.float_conv(d, g)
            self.store_output(d, g, values, bad)
            for addr, size in staging:
                self.mark_undef(addr, size, True)
            self.rows_issued = g["out_h"] * g["out_w"] * g["groups"] * g["passes"]
            return 0, None

        acts, bad_a = self.load_activations(d, g)
        weights, bias, scale, shift, bad_b = self.load_weights(d, g)
        sums = conv_sums(acts, weights, g, d)
        sums = wrap32(sums + bias[None, :])
        values = requantize(sums, scale, shift, d)
        self.store_output(d, g, values, bad_a or bad_b)
        for addr, size in staging:
            self.mark_undef(addr, size, True)
        self.rows_issued = g["out_h"] * g["out_w"] * g["groups"] * g["passes"]
        return 0, None

    def float_conv(self, d, g):
        """Float GEMM or CONV: output codes (pixels, groups x channels) and
        whether any input byte it used was undefined."""
        ch = self.channels
        fmt = d.afmt
        per_chunk = 256 // element_bits(fmt)
        total = g["chunks"] * per_chunk
        taps = g["kh"] * g["kw"]
        line = d.a_line if d.opcode != OP_GEMM else d.a_pix
        span = ceil_div(g["in_c"] * element_bits(fmt), 8)

        # A codes with elements beyond C forced to +0
        acts = np.zeros((g["in_h"], g["in_w"], total), dtype=np.int64)
        bad = False
        for ih in range(g["in_h"]):
            for iw in range(g["in_w"]):
                raw, undef = self.read(d.a_addr + ih * line + iw * d.a_pix, g["a_pixel"], d.a_res)
                acts[ih, iw] = decode_codes(raw, fmt, g["in_c"], total)
                bad |= undef[:span].any()

        # B codes beyond K forced to +0, FP32 bias from the parameters
        raw, undef = self.read(d.b_addr, g["groups"] * g["group_bytes"], d.b_res)
        weights = np.zeros((g["groups"] * ch, taps, total), dtype=np.int64)
        bias = np.zeros(g["groups"] * ch, dtype=np.int64)
        for n in range(g["groups"] * ch):
            group, j = divmod(n, ch)
            off = group * g["group_bytes"] + j * g["kb"]
            for tap in range(taps):
                piece = raw[off + tap * g["a_pixel"]: off + (tap + 1) * g["a_pixel"]]
                weights[n, tap] = decode_codes(piece, fmt, g["in_c"], total)
                if n < g["out_c"]:
                    start = off + tap * g["a_pixel"]
                    bad |= undef[start:start + span].any()
            poff = group * g["group_bytes"] + ch * g["kb"] + j * 8
            bias[n] = int.from_bytes(bytes(raw[poff:poff + 4]), "little")
            if n < g["out_c"]:
                bad |= undef[poff:poff + 4].any()

        sums = float_sums(fmt, pad_input(acts, g, 0), weights, bias, g)
        values = float_post(sums, d)
        values[:, g["out_c"]:] = 0
        return values, bad

    def store_output(self, d, g, values, undefined):
        """values: (out pixels, groups x channels) before packing."""
        values = np.array(values, dtype=np.int64)
        values[:, g["out_c"]:] = 0
        pixels = self.c_regions(d, g)
        for index, (addr, size) in enumerate(pixels):
            raw = np.zeros(size, dtype=np.uint8)
            packed = encode_elems(values[index], d.ofmt)
            raw[:packed.size] = packed
            undef = np.full(size, bool(undefined))
            self.write(addr, raw, d.c_res, undef)

    # DWCONV
    def dw_shape_fails(self, d):
        return d.out_c != d.in_c or d.kh * d.kw > 32

    def dw_weights(self, d, g):
        """Taps (N, kh x kw), bias, scale and shift of every channel, and
        whether a byte that a valid channel uses is undefined."""
        ch = self.channels
        taps = d.kh * d.kw
        raw, undef = self.read(d.b_addr, g["groups"] * g["group_bytes"], d.b_res)
        count = g["groups"] * ch
        weights = np.zeros((count, taps), dtype=np.int64)
        bias = np.zeros(count, dtype=np.int64)
        scale = np.zeros(count, dtype=np.int64)
        shift = np.zeros(count, dtype=np.int64)
        bad = False
        for n in range(d.out_c):
            group, lane = divmod(n, ch)
            row = group * g["group_bytes"] + 32 * lane
            weights[n] = decode_int(raw[row:row + taps], INT8, d.bsigned, taps)
            param = group * g["group_bytes"] + 32 * ch + 8 * lane
            bias[n] = int.from_bytes(bytes(raw[param:param + 4]), "little", signed=True)
            scale[n] = int(raw[param + 4]) | int(raw[param + 5]) << 8
            shift[n] = raw[param + 6] & 0x3F
            bad |= undef[row:row + taps].any() or undef[param:param + 7].any()
        return weights, bias, scale, shift, bad

    def dw_sums(self, d, g, acts, weights, bias):
        """INT32 sums (out pixels, channels): bias, then every tap of the
        channel's own input, with the pad value outside the input."""
        channels = weights.shape[0]
        pad = as_byte(d.padv, d.asigned)
        oh = np.arange(d.out_h)[:, None]
        ow = np.arange(d.out_w)[None, :]
        sums = np.broadcast_to(bias, (d.out_h, d.out_w, channels)).copy()
        for kr in range(d.kh):
            for kc in range(d.kw):
                ih = oh * d.sh - d.pt + kr * d.dh
                iw = ow * d.sw - d.pl + kc * d.dw
                inside = (ih >= 0) & (ih < d.in_h) & (iw >= 0) & (iw < d.in_w)
                picked = acts[np.clip(ih, 0, d.in_h - 1), np.clip(iw, 0, d.in_w - 1)]
                values = np.zeros((d.out_h, d.out_w, channels), dtype=np.int64)
                values[:, :, :d.in_c] = np.where(inside[:, :, None], picked, pad)
                sums += values * weights[:, kr * d.kw + kc][None, None, :]
        return wrap32(sums.reshape(d.out_h * d.out_w, channels))

    def job_dwconv(self, d):
        g = self.geometry(d)
        reads_spm = self.staging(d)
        if d.a_res:
            reads_spm += self.a_regions(d, g)
        if d.b_res:
            reads_spm.append((d.b_addr, g["groups"] * g["group_bytes"]))
        outputs = [(a, s, d.c_res) for a, s in self.c_regions(d, g)]
        staging = self.staging(d)
        error = self._job_faults(d, g, reads_spm)
        if error:
            self._fail_outputs(outputs)
            for addr, size in staging:
                self.mark_undef(addr, size, True)
            return error.cause, error

        acts, bad_a = self.load_activations(d, g)
        weights, bias, scale, shift, bad_b = self.dw_weights(d, g)
        sums = self.dw_sums(d, g, acts, weights, bias)
        self.store_output(d, g, requantize(sums, scale, shift, d), bad_a or bad_b)
        for addr, size in staging:
            self.mark_undef(addr, size, True)
        self.rows_issued = g["out_h"] * g["out_w"] * g["groups"] * g["passes"]
        return 0, None

    # ELTWISE
    def eltwise_geometry(self, d):
        """Words 10 and 11 are ignored: the output has the input's shape and N is C."""
        ch = self.channels
        g = dict(in_h=d.in_h, in_w=d.in_w, out_h=d.in_h, out_w=d.in_w, in_c=d.in_c,
                 out_c=d.in_c, kh=1, kw=1, sh=1, sw=1, dh=1, dw=1, pt=0, pl=0, pb=0, pr=0)
        g["a_pixel"] = chunk_bytes(d.in_c, INT8)
        g["chunks"] = g["a_pixel"] // 32
        g["groups"] = ceil_div(d.in_c, ch)
        g["passes"] = 2
        g["kb"] = 0
        g["params"] = 0
        g["group_bytes"] = 0
        size_bits = element_bits(d.ofmt) if d.ofmt in INT_OUT else 8
        g["out_pixel"] = round_up(g["groups"] * ch * size_bits // 8, 32)
        g["tile_rows"] = min(d.tile, d.in_h)
        g["tile_pixels"] = g["tile_rows"] * d.in_w
        return g

    def eltwise_slot_needs(self, d, g):
        """A and B slots hold the input band of one tile, C one tile of output."""
        band = g["tile_rows"] * g["in_w"] * g["a_pixel"]
        return {"a": band, "b": band, "c": g["tile_pixels"] * g["out_pixel"]}

    def eltwise_span(self, g, line, pix, pixel):
        return region_span((g["in_h"], line), (g["in_w"], pix), pixel)

    def check_eltwise(self, d):
        """Descriptor checks of an ELTWISE job; the opcode itself is known to be good."""
        if d.ewop > EW_MIN:
            return CAUSE["OPCODE"]
        if d.afmt != INT8 or d.bfmt != INT8 or d.ofmt not in INT_OUT:
            return CAUSE["FORMAT"]

        # B is read with A's strides, so they must suit B's memory as well
        items = [(d.a_addr, d.a_res), (d.a_pix, d.a_res), (d.a_line, d.a_res),
                 (d.b_addr, d.b_res), (d.a_pix, d.b_res), (d.a_line, d.b_res),
                 (d.c_addr, d.c_res), (d.c_pix, d.c_res), (d.c_line, d.c_res)]
        for res, stg, slot in ((d.a_res, d.a_stg, d.a_slot), (d.b_res, d.b_stg, d.b_slot),
                               (d.c_res, d.c_stg, d.c_slot)):
            if not res:
                items += [(stg, 1), (slot, 1)]
        for value, resident in items:
            if value % (32 if resident else 16):
                return CAUSE["ALIGN"]

        g = self.eltwise_geometry(d)
        regions = []
        if d.a_res:
            regions.append((d.a_addr, self.eltwise_span(g, d.a_line, d.a_pix, g["a_pixel"])))
        if d.b_res:
            regions.append((d.b_addr, self.eltwise_span(g, d.a_line, d.a_pix, g["a_pixel"])))
        if d.c_res:
            regions.append((d.c_addr, self.eltwise_span(g, d.c_line, d.c_pix, g["out_pixel"])))
        regions += self.staging(d)
        for base, size in regions:
            if base + size > self.spm_bytes:
                return CAUSE["RANGE"]

        if 0 in (d.in_h, d.in_w, d.in_c, d.tile):
            return CAUSE["SHAPE"]
        if d.tile > 256 or g["tile_pixels"] > 256:
            return CAUSE["SHAPE"]
        need = self.eltwise_slot_needs(d, g)
        for res, slot, key in ((d.a_res, d.a_slot, "a"), (d.b_res, d.b_slot, "b"),
                               (d.c_res, d.c_slot, "c")):
            if not res and slot < need[key]:
                return CAUSE["SHAPE"]
        if not d.c_res and d.c_pix != g["out_pixel"]:
            return CAUSE["SHAPE"]
        return 0

    def eltwise_pixels(self, d, g, base):
        """Addresses of every input pixel of a tensor at base, with A's strides."""
        return [base + ih * d.a_line + iw * d.a_pix
                for ih in range(g["in_h"]) for iw in range(g["in_w"])]

    def eltwise_faults(self, d, g):
        """AXI errors on the tensors in DRAM, then scratchpad and accumulator ECC."""
        pixel = g["a_pixel"]
        reads = []
        for base, resident in ((d.a_addr, d.a_res), (d.b_addr, d.b_res)):
            if not resident:
                reads += [(addr, pixel) for addr in self.eltwise_pixels(d, g, base)]
        writes = [] if d.c_res else self.c_regions(d, g)
        error = self._axi_check(reads, writes)
        if error:
            return error

        for addr, size in self.staging(d):
            self._spm_written(addr, size)
        spm_reads = []
        for base, resident in ((d.a_addr, d.a_res), (d.b_addr, d.b_res)):
            if resident:
                spm_reads += [(addr, pixel) for addr in self.eltwise_pixels(d, g, base)]
        error = self._ue_check(spm_reads + self.staging(d))
        if error:
            return error

        # the first pass of each group writes x_a to the accumulator and the second reads it
        inj = self.inj
        if inj and inj["target"]:
            row, channel = inj["addr"] & 0xFF, (inj["addr"] >> 8) & 0xFF
            if row < g["tile_pixels"] and channel < self.channels:
                self.inj = None
                if inj["double"]:
                    return JobError(CAUSE["ECC_UE"], addr=row | channel << 8, kind="ecc")
                self.events.append("ce")
        return None

    def eltwise_read(self, d, g, base, resident, signed):
        """Elements (pixels, C) of one input, and whether any byte used was undefined."""
        count = g["in_c"]
        values = np.zeros((g["in_h"] * g["in_w"], count), dtype=np.int64)
        bad = False
        for index, addr in enumerate(self.eltwise_pixels(d, g, base)):
            raw, undef = self.read(addr, g["a_pixel"], resident)
            values[index] = decode_int(raw, INT8, signed, count)
            bad |= bool(undef[:count].any())
        return values, bad

    def job_eltwise(self, d):
        g = self.eltwise_geometry(d)
        outputs = [(addr, size, d.c_res) for addr, size in self.c_regions(d, g)]
        staging = self.staging(d)
        error = self.eltwise_faults(d, g)
        if error:
            self._fail_outputs(outputs)
            for addr, size in staging:
                self.mark_undef(addr, size, True)
            return error.cause, error

        # every input is read before any output is written, which output over A relies on
        a, bad_a = self.eltwise_read(d, g, d.a_addr, d.a_res, d.asigned)
        b, bad_b = self.eltwise_read(d, g, d.b_addr, d.b_res, d.bsigned)
        x_a = d.ew_sa * (a - as_byte(d.ew_za, d.asigned))
        x_b = d.ew_sb * (b - as_byte(d.ew_zb, d.bsigned))
        result = eltwise_op(d.ewop, x_a, x_b)

        count = g["in_c"]
        h = np.full(count, min(d.ew_sh, 47), dtype=np.int64)
        y = requantize(result, np.ones(count, dtype=np.int64), h, d)
        values = np.zeros((y.shape[0], g["groups"] * self.channels), dtype=np.int64)
        values[:, :count] = y
        self.store_output(d, g, values, bad_a or bad_b)
        for addr, size in staging:
            self.mark_undef(addr, size, True)
        self.rows_issued = g["in_h"] * g["in_w"] * g["groups"] * g["passes"]
        return 0, None


def eltwise_op(op, x_a, x_b):
    """r of an element-wise operation: the low 32 bits of the exact result, signed."""
    x_a = np.asarray(x_a, dtype=object)
    x_b = np.asarray(x_b, dtype=object)
    exact = {EW_ADD: lambda: x_a + x_b, EW_SUB: lambda: x_a - x_b, EW_MUL: lambda: x_a * x_b,
             EW_MAX: lambda: np.maximum(x_a, x_b), EW_MIN: lambda: np.minimum(x_a, x_b)}[op]()
    low = np.vectorize(lambda v: ((int(v) + (1 << 31)) % (1 << 32)) - (1 << 31), otypes=[object])
    return low(exact).astype(np.int64)


def pad_input(acts, g, pad):
    in_h, in_w, in_c = acts.shape
    extra_h = g["pt"] + (g["out_h"] - 1) * g["sh"] + (g["kh"] - 1) * g["dh"] + 1
    extra_w = g["pl"] + (g["out_w"] - 1) * g["sw"] + (g["kw"] - 1) * g["dw"] + 1
    height = max(extra_h, g["pt"] + in_h)
    width = max(extra_w, g["pl"] + in_w)
    padded = np.full((height, width, in_c), pad, dtype=np.int64)
    padded[g["pt"]:g["pt"] + in_h, g["pl"]:g["pl"] + in_w] = acts
    return padded


def tap_view(padded, g, kr, kc):
    r0, c0 = kr * g["dh"], kc * g["dw"]
    return padded[r0:r0 + (g["out_h"] - 1) * g["sh"] + 1:g["sh"],
                  c0:c0 + (g["out_w"] - 1) * g["sw"] + 1:g["sw"]]


def conv_sums(acts, weights, g, d):
    """INT32 sums without bias: im2col and one int64 matmul."""
    padded = pad_input(acts, g, pad_element(d))
    taps = []
    for kr in range(g["kh"]):
        for kc in range(g["kw"]):
            taps.append(tap_view(padded, g, kr, kc).reshape(g["out_h"] * g["out_w"], -1))
    cols = np.concatenate(taps, axis=1)
    mat = weights.reshape(weights.shape[0], -1)
    return cols @ mat.T


# Float stage. The sums are computed on whole arrays here, because a scalar
# stage is far too slow for the larger jobs; every stage of a job, or a fixed
# sample of them in the larger ones, is then recomputed by tad_fp.stage and
# any difference fails the model.
FP_CHECK_CALLS = 20000


def float_fields(codes, fmt):
    """Sign, unbiased exponent, significand with its hidden bit, and masks
    of zero (denormals included), infinity and NaN."""
    exp_bits, man_bits, bias = FLOAT_LAYOUT[fmt]
    total = 1 + exp_bits + man_bits
    sign = (codes >> (total - 1)) & 1
    field = (codes >> man_bits) & ((1 << exp_bits) - 1)
    man = codes & ((1 << man_bits) - 1)
    top = (1 << exp_bits) - 1
    zero = field == 0
    if fmt == E4M3:
        inf = np.zeros(codes.shape, dtype=bool)
        nan = (field == top) & (man == (1 << man_bits) - 1)
    else:
        inf = (field == top) & (man == 0)
        nan = (field == top) & (man != 0)
    sig = np.where(zero | inf | nan, 0, man | (1 << man_bits))
    return sign, field - bias, sig, zero, inf, nan


LIMB = 49


def limb_carry(high, low):
    """Carries a signed low part into the high part, leaving 0 <= low < 2^LIMB."""
    carry = low >> LIMB
    return high + carry, low - (carry << LIMB)


def bit_length(values):
    """Bit lengths of nonnegative integers below 2^53, which float64 holds exactly."""
    return np.where(values > 0, np.frexp(values.astype(np.float64))[1], 0).astype(np.int64)


def fp_stage_array(fmt, a_words, b_words, acc):
    """One stage on arrays of 32-bit words, as the specification's
    Floating-point stage section states it; returns FP32 words."""
    width = element_bits(fmt)
    man_bits = FLOAT_LAYOUT[fmt][1]
    a_words, b_words, acc = np.broadcast_arrays(np.asarray(a_words, dtype=np.int64),
                                                np.asarray(b_words, dtype=np.int64),
                                                np.asarray(acc, dtype=np.int64))
    mask = (1 << width) - 1
    terms = []
    nan = np.zeros(acc.shape, dtype=bool)
    pos_inf = np.zeros(acc.shape, dtype=bool)
    neg_inf = np.zeros(acc.shape, dtype=bool)

    # products: exact, exponent kept wide
    for slot in range(32 // width):
        sa, ea, ma, za, ia, na = float_fields((a_words >> (width * slot)) & mask, fmt)
        sb, eb, mb, zb, ib, nb = float_fields((b_words >> (width * slot)) & mask, fmt)
        sign = sa ^ sb
        p_nan = na | nb | (ia & zb) | (za & ib)
        p_inf = (ia | ib) & ~p_nan
        nan |= p_nan
        pos_inf |= p_inf & (sign == 0)
        neg_inf |= p_inf & (sign == 1)
        live = ~(za | zb | ia | ib | na | nb)
        terms.append((sign, ea + eb, ea + eb - 2 * man_bits, np.where(live, ma * mb, 0), live))

    # incoming FP32 value
    sc, ec, mc, zc, ic, nc = float_fields(acc & 0xFFFFFFFF, FP32)
    nan |= nc
    pos_inf |= ic & (sc == 0)
    neg_inf |= ic & (sc == 1)
    live = ~(zc | ic | nc)
    terms.append((sc, ec, ec - 23, np.where(live, mc, 0), live))

    # align to the largest exponent in the window, sticky below it
    floor = -(1 << 20)
    top = np.full(acc.shape, floor, dtype=np.int64)
    for sign, exponent, lsb, sig, live in terms:
        top = np.where(live, np.maximum(top, exponent), top)
    base = top - 92

    # The 97-bit window sum does not fit an int64, so each aligned term is
    # split at bit 49 into a high and a low part, summed apart
    cut_count = np.zeros(acc.shape, dtype=np.int64)
    cut_sign = np.zeros(acc.shape, dtype=np.int64)
    cut_sig = np.zeros(acc.shape, dtype=np.int64)
    cut_lsb = np.zeros(acc.shape, dtype=np.int64)
    high = np.zeros(acc.shape, dtype=np.int64)
    low = np.zeros(acc.shape, dtype=np.int64)
    kept_high = np.zeros(acc.shape, dtype=np.int64)
    kept_low = np.zeros(acc.shape, dtype=np.int64)
    for sign, exponent, lsb, sig, live in terms:
        shift = np.where(live, lsb - base, 0)
        right = np.clip(-shift, 0, 62)
        dropped = (sig & ((np.int64(1) << right) - 1)) != 0
        up = np.clip(shift, 0, 96)
        upper = np.clip(up - LIMB, 0, 62)
        lower = np.clip(LIMB - up, 0, 62)
        term_high = np.where(up >= LIMB, sig << upper, sig >> lower)
        term_low = np.where(up >= LIMB, 0, (sig & ((np.int64(1) << lower) - 1)) << np.minimum(up, LIMB))
        term_low = np.where(shift < 0, (sig >> right) | dropped, term_low)
        term_high = np.where(shift < 0, 0, term_high)
        negate = np.where(sign == 1, -1, 1)
        high += negate * term_high
        low += negate * term_low
        kept_high += np.where(dropped, 0, negate * term_high)
        kept_low += np.where(dropped, 0, negate * term_low)
        cut_count += dropped
        cut_sign = np.where(dropped, sign, cut_sign)
        cut_sig = np.where(dropped, sig, cut_sig)
        cut_lsb = np.where(dropped, lsb, cut_lsb)
    high, low = limb_carry(high, low)
    kept_high, kept_low = limb_carry(kept_high, kept_low)

    # magnitude of the sum, or the cut term alone under the isolated term rule
    negative = high < 0
    magnitude_high = np.where(negative, np.where(low == 0, -high, -high - 1), high)
    magnitude_low = np.where(negative & (low != 0), (np.int64(1) << LIMB) - low, low)
    isolated = (cut_count == 1) & (kept_high == 0) & (kept_low == 0)
    negative = np.where(isolated, cut_sign == 1, negative)
    magnitude_high = np.where(isolated, 0, magnitude_high)
    magnitude_low = np.where(isolated, cut_sig, magnitude_low)
    base = np.where(isolated, cut_lsb, base)

    # down to 61 bits with a sticky bit, which rounds the same
    msb = np.where(magnitude_high > 0, LIMB + bit_length(magnitude_high), bit_length(magnitude_low)) - 1
    squeeze = np.clip(msb - 60, 0, LIMB)
    magnitude = ((magnitude_high << (LIMB - squeeze)) | (magnitude_low >> squeeze)
                 | ((magnitude_low & ((np.int64(1) << squeeze) - 1)) != 0))
    msb -= squeeze
    base = base + squeeze

    # one rounding to nearest even
    drop = msb - 23
    down = np.clip(drop, 0, 62)
    quotient = np.where(drop > 0, magnitude >> down, magnitude << np.clip(-drop, 0, 62))
    rest = magnitude & ((np.int64(1) << down) - 1)
    half = np.where(down > 0, np.int64(1) << np.maximum(down - 1, 0), 1 << 62)
    quotient += (drop > 0) & ((rest > half) | ((rest == half) & ((quotient & 1) == 1)))
    carry = quotient >> 24
    quotient >>= carry
    biased = msb + carry + base + 127
    sign = negative.astype(np.int64)
    word = sign << 31 | biased << 23 | (quotient & 0x7FFFFF)
    word = np.where(biased >= 255, sign << 31 | 0x7F800000, word)
    word = np.where(biased < 1, sign << 31, word)
    word = np.where(magnitude == 0, 0, word)

    # specials
    word = np.where(pos_inf, 0x7F800000, word)
    word = np.where(neg_inf, 0xFF800000, word)
    word = np.where(nan | (pos_inf & neg_inf), FP32_NAN, word)
    return word


class StageCheck:
    """Recomputes stages with tad_fp.stage; a difference is a model error."""

    def __init__(self, calls, seed):
        import tad_fp
        self.stage = tad_fp.stage
        self.rng = np.random.default_rng(seed)
        self.share = min(1.0, FP_CHECK_CALLS / max(calls, 1))
        self.checked = 0

    def __call__(self, fmt, a_words, b_words, acc, result):
        a_words, b_words, acc = np.broadcast_arrays(a_words, b_words, acc)
        lanes = np.flatnonzero(self.rng.random(acc.size) < self.share)
        for lane in lanes:
            a, b, c, r = (int(v.flat[lane]) for v in (a_words, b_words, acc, result))
            expect = self.stage(fmt, a, b, c)[0] & 0xFFFFFFFF
            if expect != r & 0xFFFFFFFF:
                raise ValueError("float stage: format %d A %08x B %08x in %08x: array %08x, "
                                 "tad_fp %08x" % (fmt, a, b, c, r & 0xFFFFFFFF, expect))
        self.checked += lanes.size


def float_words(codes, fmt):
    """Codes (..., elements) packed into 32-bit words (..., elements / per word)."""
    width = element_bits(fmt)
    per = 32 // width
    grouped = codes.reshape(codes.shape[:-1] + (codes.shape[-1] // per, per))
    words = np.zeros(grouped.shape[:-1], dtype=np.int64)
    for slot in range(per):
        words |= grouped[..., slot] << (width * slot)
    return words


def float_sums(fmt, padded, weights, bias, g):
    """FP32 words (pixels, channels): the bias, then the passes in weight
    order, each through stages 0 to 7."""
    pixels = g["out_h"] * g["out_w"]
    channels = weights.shape[0]
    acc = np.broadcast_to(bias[None, :] & 0xFFFFFFFF, (pixels, channels)).copy()
    check = StageCheck(pixels * channels * g["passes"] * 8, seed=pixels * 7919 + channels)
    b_words = float_words(weights, fmt)
    for kr in range(g["kh"]):
        for kc in range(g["kw"]):
            view = tap_view(padded, g, kr, kc).reshape(pixels, -1)
            a_words = float_words(view, fmt)
            tap = kr * g["kw"] + kc
            for chunk in range(g["chunks"]):
                for stage in range(8):
                    column = chunk * 8 + stage
                    a = a_words[:, column][:, None]
                    b = b_words[:, tap, column][None, :]
                    result = fp_stage_array(fmt, a, b, acc)
                    check(fmt, a, b, acc, result)
                    acc = result
    return acc


def fp32_values(words):
    return (np.asarray(words, dtype=np.int64) & 0xFFFFFFFF).astype(np.uint32).view(np.float32)


def float_activation(words, d):
    """ReLU or clamp on FP32 words; a NaN passes both."""
    x = fp32_values(words)
    nan = np.isnan(x)
    if d.act == ACT_RELU:
        x = np.where(x > 0, x, np.float32(0.0))
    elif d.act == ACT_CLAMP:
        low = np.float32(as_byte(d.cmin, True))
        high = np.float32(as_byte(d.cmax, True))
        x = np.where(x < low, low, x)
        x = np.where(x > high, high, x)
    words = x.view(np.uint32).astype(np.int64)
    return np.where(nan, FP32_NAN, words)


def float_convert(words, fmt, saturate):
    """FP32 words to codes of the output format: nearest even, subnormals
    kept, overflow to infinity or the largest number, canonical NaN."""
    import ml_dtypes

    largest, infinity, nan_code = FLOAT_CODES[fmt]
    x = fp32_values(words)
    if fmt == FP32:
        codes = np.asarray(words, dtype=np.int64) & 0xFFFFFFFF
        return np.where(np.isnan(x), nan_code, codes)
    dtype = {BF16: ml_dtypes.bfloat16, FP16: np.float16, E4M3: ml_dtypes.float8_e4m3fn,
             E5M2: ml_dtypes.float8_e5m2}[fmt]
    with np.errstate(over="ignore", invalid="ignore"):
        y = x.astype(dtype)
    codes = y.view(np.uint8 if y.itemsize == 1 else np.uint16).astype(np.int64)
    width = element_bits(fmt)
    sign = (np.asarray(words, dtype=np.int64) >> 31 & 1) << (width - 1)

    # ml-dtypes gives NaN for an E4M3 overflow and infinity elsewhere
    y_wide = y.astype(np.float32)
    over = ~np.isnan(x) & (np.isinf(x) | ~np.isfinite(y_wide))
    if fmt == E4M3 or saturate:
        codes = np.where(over, sign | largest, codes)
    else:
        codes = np.where(over, sign | infinity, codes)
    return np.where(np.isnan(x), nan_code, codes)


def float_post(words, d):
    return float_convert(float_activation(words, d), d.ofmt, d.fsat)


class Test:
    """Builds one test case: memory image, ring, actions and expected values."""

    def __init__(self, name, build, seed):
        self.name = name
        self.build = build
        self.channels = BUILDS[build]["channels"]
        self.spm_bytes = BUILDS[build]["spm_bytes"]
        self.rng = np.random.default_rng(seed)
        self.engine = Engine(build)
        self.engine.rows_issued = 0
        self.init_image = np.zeros(DRAM_BYTES, dtype=np.uint8)
        self.poked = np.zeros(DRAM_BYTES // BEAT, dtype=bool)
        self.actions = []
        self.expect_regions = []
        self.dram_next = DRAM_BASE + 0x10000
        self.spm_next = 0
        self.stage_next = self.spm_bytes
        self.stage_low = self.spm_bytes
        self.ring_base = None
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.halted = False
        self.enabled = False
        self.irq_status = 0
        self.irq_enable = IRQ_DONE | IRQ_ERROR | IRQ_ALARM_UE | IRQ_FATAL
        self.alarm = 0
        self.last_job = 0
        self.last_cause = 0
        self.err_info = 0
        self.err = None
        self.descs = {}
        self.ring_written = set()
        self.jobs_ended = 0
        self.rows = 0
        self.snapshots = 0
        self.fatal = False
        self.scrub_init()

    # actions
    def act(self, op, *args, note=""):
        args = list(args) + [0] * (4 - len(args))
        self.actions.append((ACTIONS[op], [a & 0xFFFFFFFF for a in args], op, note))

    def wr(self, reg, value, note=""):
        self.act("WR", CSR[reg] if isinstance(reg, str) else reg, value, note=note or str(reg))

    def rd(self, reg, expect, mask=0xFFFFFFFF, note=""):
        self.act("RD", CSR[reg] if isinstance(reg, str) else reg, expect, mask, note=note or str(reg))

    def wait(self, cycles):
        self.act("WAIT", cycles)

    def memcfg(self, latency=150, bp_aw=0, bp_w=0, bp_b=0, bp_ar=0, bp_r=0, seed=1, w_early=False,
               hold_ar=False, hold_w=False, hold_b=False, hold_r=False):
        """Latency in cycles, backpressure as stall probability out of 256.
        With w_early the memory takes W beats before their AW, and a hold
        flag stops its channel (AR, W, B or R) until the next memcfg."""
        packed = bp_aw | bp_w << 8 | bp_b << 16 | bp_ar << 24
        flags = (256 if w_early else 0) | (512 if hold_ar else 0) | (1024 if hold_w else 0) \
            | (2048 if hold_b else 0) | (4096 if hold_r else 0)
        self.act("MEMCFG", latency, packed, bp_r | flags, seed)

    def error_range(self, slot, kind, resp, addr, nbytes, beat=False):
        """kind 'rd' or 'wr': bursts touching [addr, addr + nbytes) get resp.
        With beat, only the read beats inside the range get it and the other
        beats of their bursts answer OKAY."""
        if beat and kind != "rd":
            raise ValueError("a write burst has one response")
        flags = (1 if kind == "wr" else 0) | (2 if beat else 0) | resp << 4
        flags |= ((addr >> 32) & 0xFF) << 8
        self.act("ERRRANGE", slot, flags, addr, nbytes, note=kind + (" beat" if beat else ""))
        (self.engine.wr_errors if kind == "wr" else self.engine.rd_errors).append(
            (addr, addr + nbytes, resp))

    def mem_hold(self, r_ids=0, w=False, b=False, r_on_error=False, b_on_error=False, note=""):
        """Holds the R beats of the IDs in the mask r_ids, and the W and B
        channels, until the next mem_hold. r_on_error and b_on_error start
        a hold of R (every ID) or B after the next error response there."""
        held = (r_ids & 0xFFFF) | (1 << 16 if w else 0) | (1 << 17 if b else 0)
        self.act("MEMHOLD", held, (1 if r_on_error else 0) | (2 if b_on_error else 0),
                 note=note or "memory hold")

    def axi_keep(self, *names):
        """Keeps the handshake counts named in AXI_COUNTS for axi_count."""
        for name in names:
            self.act("AXICNT", AXI_COUNTS[name] | 1 << 8, note="keep " + name)

    def axi_count(self, name, low, high=None):
        """Handshakes since axi_keep, from low to high (low alone: exactly)."""
        self.act("AXICNT", AXI_COUNTS[name], low, low if high is None else high, note=name)
    def read_windows(self, *regions):
        """Only the ring and the (addr, nbytes) regions may be read: any other
        read burst fails the test and answers DECERR. No regions lifts the
        limit."""
        windows = [(self.ring_base, 128 * self.ring_size)] + list(regions) if regions else []
        if len(windows) > 8:
            raise ValueError("the memory model holds 8 read windows")
        for slot in range(8):
            addr, nbytes = windows[slot] if slot < len(windows) else (0, 0)
            self.act("RDWIN", slot, (addr >> 32) & 0xFF, addr, nbytes,
                     note="read window %d" % slot if nbytes else "no read window %d" % slot)
        self.engine.rd_windows = [(addr, addr + nbytes) for addr, nbytes in windows]

    def clear_error_ranges(self):
        self.act("ERRCLR")
        self.engine.rd_errors.clear()
        self.engine.wr_errors.clear()

    # allocation
    def alloc(self, nbytes, align=4096):
        addr = round_up(self.dram_next, align)
        self.dram_next = addr + nbytes
        if self.dram_next > DRAM_BASE + DRAM_BYTES:
            raise ValueError("DRAM model too small")
        return addr

    def spm_alloc(self, nbytes, align=32):
        """Resident tensors grow up from zero."""
        addr = round_up(self.spm_next, align)
        self.spm_next = addr + round_up(nbytes, 32)
        if self.spm_next > self.stage_low:
            raise ValueError("scratchpad full")
        return addr

    def stage_alloc(self, nbytes):
        """Staging regions grow down from the top, afresh for every job."""
        self.stage_next -= round_up(nbytes, 32)
        if self.stage_next < self.spm_next:
            raise ValueError("scratchpad full")
        self.stage_low = min(self.stage_low, self.stage_next)
        return self.stage_next

    def poke(self, addr, data):
        """Initial DRAM content, in place before the simulation starts."""
        data = np.asarray(data, dtype=np.uint8)
        off = addr - DRAM_BASE
        if self.engine.dram_undef[off:off + data.size].any():
            raise ValueError("poke over a region a job has written")
        self.engine.dram[off:off + data.size] = data
        self.init_image[off:off + data.size] = data

    def host_write(self, addr, data):
        """DRAM bytes written by the host at this point of the run, in 64-bit words."""
        data = np.asarray(data, dtype=np.uint8)
        if addr % 8 or data.size % 8:
            raise ValueError("host writes are whole 64-bit words")
        off = addr - DRAM_BASE
        for word in range(0, data.size, 8):
            value = int.from_bytes(bytes(data[word:word + 8]), "little")
            self.act("DRAMWR", off + word, value & 0xFFFFFFFF, value >> 32,
                     note="host write %x" % (addr + word))
        self.engine.dram[off:off + data.size] = data
        self.engine.dram_undef[off:off + data.size] = False

    def garbage(self, nbytes):
        return self.rng.integers(0, 256, nbytes, dtype=np.uint8)

    # tensors
    def rand_elems(self, shape, fmt, signed):
        lo, hi = int_range(fmt, signed)
        return self.rng.integers(lo, hi + 1, size=shape, dtype=np.int64)

    def rand_float(self, shape, fmt, exponents, extremes=(), share=0.04, zeros=0.02):
        """Float codes with unbiased exponents drawn from the range exponents;
        each range in extremes replaces a share of them, and a further share
        are zeros or denormals (which the stage flushes)."""
        exp_bits, man_bits, bias = FLOAT_LAYOUT[fmt]
        low, high = exponents
        exponent = self.rng.integers(low, high + 1, size=shape)
        for low, high in extremes:
            pick = self.rng.random(shape) < share
            exponent = np.where(pick, self.rng.integers(low, high + 1, size=shape), exponent)
        field = np.clip(exponent + bias, 1, (1 << exp_bits) - 2 + (fmt == E4M3))
        man = self.rng.integers(0, 1 << man_bits, size=shape)
        if fmt == E4M3:
            man = np.where(field == 15, np.minimum(man, 6), man)
        flush = self.rng.random(shape) < zeros
        field = np.where(flush, 0, field)
        sign = self.rng.integers(0, 2, size=shape)
        return (sign << (exp_bits + man_bits) | field << man_bits | man).astype(np.int64)

    def sweep_float(self, shape, fmt, low, high, width=2):
        """Float codes whose exponents centre on a value that climbs from low
        to high along the first axis, so that rows (or channels) span a range
        of magnitudes."""
        exp_bits, man_bits, bias = FLOAT_LAYOUT[fmt]
        lowest, highest = 1 - bias, (1 << exp_bits) - 2 - bias + (fmt == E4M3)
        rows = np.empty(shape, dtype=np.int64)
        for row, centre in enumerate(np.linspace(low, high, shape[0]).round().astype(int)):
            span = (max(centre - width, lowest), min(centre + width, highest))
            rows[row] = self.rand_float(shape[1:], fmt, span)
        return rows

    def rand_fp32(self, count, exponents):
        """FP32 words, for biases."""
        low, high = exponents
        field = self.rng.integers(low, high + 1, size=count) + 127
        man = self.rng.integers(0, 1 << 23, size=count)
        sign = self.rng.integers(0, 2, size=count)
        return (sign << 31 | field << 23 | man).astype(np.int64)

    def float_params(self, n, exponents=(-4, 4)):
        """FP32 bias; scale and shift are ignored by float jobs, so they are random."""
        bias = self.rand_fp32(n, exponents)
        return [(int(b), int(self.rng.integers(0, 1 << 16)), int(self.rng.integers(0, 64)))
                for b in bias]

    def put_rows(self, values, fmt, stride, addr=None, fill_padding=True, pad_byte=None):
        """Places rows of elements (pixels, channels) in DRAM with a row stride.
        Padding bytes hold garbage, zero or pad_byte."""
        rows, count = values.shape
        pixel = chunk_bytes(count, fmt)
        if addr is None:
            addr = self.alloc(rows * stride)
        for row in range(rows):
            if pad_byte is not None:
                raw = np.full(pixel, pad_byte, dtype=np.uint8)
            elif fill_padding:
                raw = self.garbage(pixel)
            else:
                raw = np.zeros(pixel, dtype=np.uint8)
            packed = encode_elems(values[row], fmt)
            if fmt == INT4 and count % 2:
                raw[packed.size - 1] = (raw[packed.size - 1] & 0xF0) | (packed[-1] & 0x0F)
                raw[:packed.size - 1] = packed[:-1]
            else:
                raw[:packed.size] = packed
            self.poke(addr + row * stride, raw)
        return addr

    def weight_image(self, weights, params, fmt, kernel=1, pad_byte=None):
        """Groups of channel weights (N, taps x K) and params (N, 4): bytes.
        Unused bytes hold garbage, or pad_byte where given."""
        n, kt = weights.shape
        k = kt // kernel
        ch = self.channels
        groups = ceil_div(n, ch)
        piece = chunk_bytes(k, fmt)
        kb = kernel * piece
        group_bytes = ch * kb + ch * 8
        image = self.garbage(groups * group_bytes)
        if pad_byte is not None:
            image[:] = pad_byte
        for ni in range(groups * ch):
            group, j = divmod(ni, ch)
            base = group * group_bytes + j * kb
            if ni < n:
                for tap in range(kernel):
                    packed = encode_elems(weights[ni, tap * k:(tap + 1) * k], fmt)
                    start = base + tap * piece
                    if fmt == INT4 and k % 2:
                        image[start:start + packed.size - 1] = packed[:-1]
                        image[start + packed.size - 1] = (image[start + packed.size - 1] & 0xF0) | (packed[-1] & 0xF)
                    else:
                        image[start:start + packed.size] = packed
            poff = group * group_bytes + ch * kb + j * 8
            if ni < n:
                bias, scale, shift = params[ni]
                image[poff:poff + 4] = np.frombuffer(int(bias & 0xFFFFFFFF).to_bytes(4, "little"), dtype=np.uint8)
                image[poff + 4:poff + 6] = np.frombuffer(int(scale).to_bytes(2, "little"), dtype=np.uint8)
                image[poff + 6] = shift
                image[poff + 7] = 0
        return image, group_bytes

    # descriptors
    def gemm(self, m, n, k, a, b, c, tile=128, afmt=INT8, ofmt=INT8, asigned=1, bsigned=1,
             osigned=1, act=ACT_NONE, ozp=0, cmin=0, cmax=0, brun=0, a_stride=None,
             staging=None, tag=0, fsat=0):
        """a, b, c: (address, resident). staging: dict of slot sizes or None."""
        d = Descriptor(opcode=OP_GEMM, tag=tag, afmt=afmt, bfmt=afmt, ofmt=ofmt,
                       asigned=asigned, bsigned=bsigned, osigned=osigned, act=act, fsat=fsat,
                       in_h=m, in_w=1, in_c=k, out_c=n, out_h=m, out_w=1,
                       kh=1, kw=1, sh=1, sw=1, dh=1, dw=1, tile=tile,
                       ozp=ozp, cmin=cmin, cmax=cmax, brun=brun)
        a_pixel = chunk_bytes(k, afmt)
        stride = a_stride or a_pixel
        d.set("a_addr", a[0]); d.set("a_res", a[1])
        d.set("b_addr", b[0]); d.set("b_res", b[1])
        d.set("c_addr", c[0]); d.set("c_res", c[1])
        d.set("a_pix", stride); d.set("a_line", stride)
        out_pixel = self.engine.out_pixel_bytes(d)
        d.set("c_pix", out_pixel); d.set("c_line", out_pixel)
        self.set_staging(d, staging)
        return d

    def set_staging(self, d, staging):
        g = self.engine.geometry(d)
        need = self.engine.slot_needs(d, g)
        staging = dict(staging or {})
        self.stage_next = self.spm_bytes
        for t in "abc":
            size = staging.get(t) or round_up(need[t], 32)
            if t == "b" and staging.get("b_all"):
                size = g["groups"] * g["group_bytes"]
            base = staging.get(t + "_base")
            if base is None:
                base = self.stage_alloc(2 * size)
            d.set(t + "_stg", base)
            d.set(t + "_slot", size)

    def copy(self, src, dst, length, lines=1, planes=1, src_line=None, src_plane=None,
             dst_line=None, dst_plane=None, tag=0):
        d = Descriptor(opcode=OP_COPY, tag=tag, afmt=INT8, bfmt=INT8, ofmt=INT8,
                       cpy_len=length, cpy_lines=lines, cpy_planes=planes)
        d.set("a_addr", src[0]); d.set("a_res", src[1])
        d.set("c_addr", dst[0]); d.set("c_res", dst[1])
        d.set("a_pix", src_line if src_line is not None else length)
        d.set("a_line", src_plane if src_plane is not None else length * lines)
        d.set("c_pix", dst_line if dst_line is not None else length)
        d.set("c_line", dst_plane if dst_plane is not None else length * lines)
        return d

    def auto_params(self, n, k, fmt, asigned, bsigned, out_bits=8):
        """Bias, scale and shift that spread the outputs over the format."""
        lo_a, hi_a = int_range(fmt, asigned)
        lo_b, hi_b = int_range(fmt, bsigned)
        spread = np.sqrt(k) * (hi_a - lo_a) * (hi_b - lo_b) / 12 + abs(lo_a + hi_a) * abs(lo_b + hi_b) * k / 4
        params = []
        for _ in range(n):
            scale = int(self.rng.integers(1 << 8, 1 << 16))
            target = 1 << (out_bits - 2)
            shift = int(np.clip(np.round(np.log2(max(spread * scale / target, 1))), 0, 47))
            shift = int(np.clip(shift + self.rng.integers(-1, 2), 0, 47))
            bias = int(self.rng.integers(-int(spread), int(spread) + 1))
            params.append((bias, scale, shift))
        return params

    def gemm_case(self, m, n, k, a_where="dram", b_where="dram", c_where="dram", afmt=INT8,
                  asigned=1, bsigned=1, a_stride=None, params=None, acts=None, weights=None,
                  pad_byte=None, **kwargs):
        """Operands placed for one GEMM. Resident operands are loaded by COPY
        jobs before it and a resident output is copied out after it. Float
        operands are codes, drawn with rand_float unless given."""
        if afmt in FLOAT_IN:
            a_vals = acts if acts is not None else self.rand_float((m, k), afmt, (-3, 3))
            w_vals = weights if weights is not None else self.rand_float((n, k), afmt, (-3, 3))
            if params is None:
                params = self.float_params(n)
        else:
            a_vals = acts if acts is not None else self.rand_elems((m, k), afmt, asigned)
            w_vals = weights if weights is not None else self.rand_elems((n, k), afmt, bsigned)
        if params is None:
            params = self.auto_params(n, k, afmt, asigned, bsigned,
                                      element_bits(kwargs.get("ofmt", INT8)))
        pixel = chunk_bytes(k, afmt)
        stride = a_stride or pixel
        a_dram = self.put_rows(a_vals, afmt, stride, pad_byte=pad_byte)
        image, group_bytes = self.weight_image(w_vals, params, afmt, pad_byte=pad_byte)
        b_dram = self.alloc(image.size)
        self.poke(b_dram, image)
        pre, post = [], []

        if a_where == "spm":
            a_spm = self.spm_alloc(m * pixel)
            pre.append(self.copy((a_dram, 0), (a_spm, 1), pixel, m, src_line=stride, dst_line=pixel))
            a, stride = (a_spm, 1), pixel
        else:
            a = (a_dram, 0)
        if b_where == "spm":
            b_spm = self.spm_alloc(image.size)
            pre.append(self.copy((b_dram, 0), (b_spm, 1), image.size))
            b = (b_spm, 1)
        else:
            b = (b_dram, 0)

        probe = Descriptor(opcode=OP_GEMM, ofmt=kwargs.get("ofmt", INT8), out_c=n)
        out_pixel = self.engine.out_pixel_bytes(probe)
        c_dram = self.alloc(m * out_pixel)
        self.poke(c_dram, self.garbage(m * out_pixel))
        if c_where == "spm":
            c_spm = self.spm_alloc(m * out_pixel)
            c = (c_spm, 1)
            post.append(self.copy((c_spm, 1), (c_dram, 0), out_pixel * m))
        else:
            c = (c_dram, 0)
        job = self.gemm(m, n, k, a, b, c, afmt=afmt, asigned=asigned, bsigned=bsigned,
                        a_stride=stride, **kwargs)
        return {"pre": pre, "job": job, "post": post, "expect": (c_dram, m * out_pixel),
                "a": a_vals, "w": w_vals, "params": params}

    # ring and CSR
    def setup(self, ring_size=64, irq_enable=None, check_id=True):
        if irq_enable is not None:
            self.irq_enable = irq_enable
        self.ring_size = ring_size
        self.ring_base = self.alloc(ring_size * 128, align=128)
        self.head = self.tail = 0
        self.descs = {}
        self.halted = False
        if check_id:
            self.rd("ID", ID_VALUE)
            spm_kib = self.spm_bytes // 1024
            self.rd("BUILD", self.channels | spm_kib << 8 | STAGE_LATENCY << 24 | BUILD_SCRUB)
        self.act("POLL", CSR["STATUS"], ST_FILLED, ST_FILLED, 20000, note="zero-fill")
        self.wr("RING_BASE_LO", self.ring_base & 0xFFFFFF80)
        self.wr("RING_BASE_HI", (self.ring_base >> 32) & 0xFF)
        self.wr("RING_SIZE", ring_size)
        self.wr("IRQ_ENABLE", self.irq_enable)
        self.wr("CTRL", CTRL_ENABLE)
        self.enabled = True
        self.rd("RING_HEAD", 0)

    def desc_addr(self, index):
        return self.ring_base + 128 * index

    def submit(self, *descs, irq_last=True):
        """Writes descriptors at the tail; the doorbell is separate."""
        indices = []
        for number, d in enumerate(descs):
            if irq_last:
                d.set("irq", 1 if number == len(descs) - 1 else 0)
            index = self.tail
            if index in self.descs:
                raise ValueError("ring slot %d used twice; use a larger ring" % index)
            raw = np.frombuffer(d.pack(), dtype=np.uint8)
            if self.desc_addr(index) in self.ring_written:
                self.host_write(self.desc_addr(index), raw)
            else:
                self.poke(self.desc_addr(index), raw)
            self.ring_written.add(self.desc_addr(index))
            self.descs[index] = d
            self.tail = (self.tail + 1) % self.ring_size
            if self.tail == self.head:
                raise ValueError("ring overflow")
            indices.append(index)
        return indices

    def doorbell(self, tail=None, outcomes=None):
        """outcomes: index -> cause forced by the test (abort, reset)."""
        self.act("DOORBELL", self.tail if tail is None else tail)
        self.advance(outcomes)

    def advance(self, outcomes=None):
        outcomes = outcomes or {}
        while self.enabled and not self.halted and self.head != self.tail:
            index = self.head
            d = self.descs[index]
            if outcomes.get(index) == "lost":
                # still running when the engine is reset
                self._job_outputs_undef(d)
                return
            if index in outcomes:
                cause = outcomes[index]
                error = JobError(cause, kind="forced")
                self._job_outputs_undef(d)
            else:
                self.engine.rows_issued = 0
                cause, error = self.engine.run(d)
                self.rows += self.engine.rows_issued
            self.end_job(index, d, cause, error)

    def _job_outputs_undef(self, d):
        e = self.engine
        if d.opcode == OP_COPY:
            for addr in e.copy_plan(d)[1]:
                e.mark_undef(addr, d.cpy_len, d.c_res)
        else:
            g = e.geometry(d)
            for addr, size in e.c_regions(d, g):
                e.mark_undef(addr, size, d.c_res)
            for addr, size in e.staging(d):
                e.mark_undef(addr, size, True)

    def end_job(self, index, d, cause, error, advance_head=True):
        self.jobs_ended += 1
        # a descriptor that failed to read has no tag
        tag = 0 if cause == CAUSE["DESC_RD"] else d.tag
        self.last_job = index | tag << 16
        self.last_cause = cause
        for event in self.engine.events:
            if event == "ce":
                self.alarm |= ALM_CE | ALM_ECC_CE
                self.irq_status |= IRQ_ALARM_CE
        self.engine.events.clear()
        if cause == 0:
            if advance_head:
                self.head = (self.head + 1) % self.ring_size
            if d.irq:
                self.irq_status |= IRQ_DONE
            return
        self.halted = True
        self.irq_status |= IRQ_ERROR
        if CAUSES[cause] in CAUSE_ALARMS:
            self.alarm |= ALM_UE | CAUSE_ALARMS[CAUSES[cause]]
            self.irq_status |= IRQ_ALARM_UE
        if cause == CAUSE["WATCHDOG"]:
            self.fatal = True
            self.irq_status |= IRQ_FATAL
        if self.err_info & ERRI_VALID:
            self.err_info |= ERRI_OVERFLOW
            return
        self.err_info = cause | ERRI_VALID | index << 16
        if error.kind == "desc":
            self.err = ("addr", self.desc_addr(index), None)
        elif error.kind in ("rd", "wr"):
            self.err = ("axi", error.kind, error.detail)
        elif error.kind == "ecc":
            self.err = ("addr", error.addr, "nonzero")
        elif CAUSES[cause] in CAUSE_ALARMS:
            self.err = ("safety", None, None)
        else:
            self.err = None

    def restart_ring(self, open_job=None):
        """Writes CTRL 0, RING_TAIL 0 and CTRL 1, which leave an empty ring at
        head zero. The job of ring index open_job, whose doorbell the test
        rang without advance, is still open: it runs to its end and reports
        its own index, and its end leaves the new head alone."""
        self.wr("CTRL", 0, note="ENABLE cleared")
        self.wr("RING_TAIL", 0, note="tail to zero")
        self.wr("CTRL", CTRL_ENABLE, note="ENABLE rises, head to zero")
        if open_job is not None:
            d = self.descs[open_job]
            self.engine.rows_issued = 0
            cause, error = self.engine.run(d)
            self.rows += self.engine.rows_issued
            self.end_job(open_job, d, cause, error, advance_head=False)
        self.head = self.tail = 0
        self.descs = {}

    def watchdog_expiry(self, index):
        """The abort watchdog ends the open job at ring index, which keeps the
        cause the model gave it: the engine is fatal, and the log, empty
        until the job end, takes WATCHDOG ahead of that end."""
        self.alarm |= ALM_UE | ALM_WATCHDOG
        self.irq_status |= IRQ_ALARM_UE | IRQ_FATAL
        self.fatal = True
        self.err_info = CAUSE["WATCHDOG"] | ERRI_VALID | ERRI_OVERFLOW | index << 16
        self.err = ("safety", None, None)

    def wait_irq(self, timeout=400000, expect=None):
        """An alarm can raise the interrupt before its job has ended, so the
        end of the job is polled for as well."""
        self.act("WAITIRQ", timeout)
        if self.halted:
            self.act("POLL", CSR["STATUS"], ST_HALTED, ST_HALTED, timeout, note="halted")
        else:
            self.act("POLL", CSR["RING_HEAD"], 0xFFFF, self.head, timeout, note="head")
        status = self.irq_status if expect is None else expect
        self.rd("IRQ_STATUS", status)
        if status:
            self.wr("IRQ_STATUS", status, note="clear IRQ_STATUS")
        self.irq_status &= ~status

    def check_ring(self):
        self.rd("RING_HEAD", self.head)
        self.rd("LAST_JOB", self.last_job)
        self.rd("LAST_CAUSE", self.last_cause, 0x1F)
        self.rd("STATUS", (ST_HALTED if self.halted else 0) | (ST_FATAL if self.fatal else 0),
                ST_HALTED | ST_FATAL)
        # A safety event may be logged when it happens and again by the job
        # it ends, so OVERFLOW is left open after one.
        safety = self.err and (self.err[2] == "nonzero" or self.err[0] == "safety")
        mask = 0xFFFF011F if safety else 0xFFFF031F
        self.rd("ERR_INFO", self.err_info, mask)
        if self.err_info & ERRI_VALID and not self.err_info & ERRI_OVERFLOW and self.err \
                and self.err[0] != "safety":
            kind, value, detail = self.err
            if kind == "addr":
                self.rd("ERR_ADDR_LO", value & 0xFFFFFFFF)
                self.rd("ERR_ADDR_HI", (value >> 32) & 0xFF, 0xFF)
                if detail == "nonzero":
                    self.act("RDNZ", CSR["ERR_DETAIL"], 0xFF, note="syndrome")
            else:
                self.act("CHKERRADDR", 1 if value == "wr" else 0)
                self.rd("ERR_DETAIL", detail, 0xFF)

    def clear_err(self):
        """Cause and index stay readable; VALID and OVERFLOW clear."""
        self.wr("ERR_INFO", ERRI_VALID, note="clear error log")
        self.err_info &= ~(ERRI_VALID | ERRI_OVERFLOW)
        self.err = None

    def skip(self):
        self.wr("CTRL", CTRL_ENABLE | CTRL_SKIP, note="skip")
        if self.halted:
            self.head = (self.head + 1) % self.ring_size

    def resume(self, outcomes=None):
        self.wr("CTRL", CTRL_ENABLE | CTRL_RESUME, note="resume")
        self.halted = False
        self.advance(outcomes)

    def skip_resume(self, outcomes=None):
        self.wr("CTRL", CTRL_ENABLE | CTRL_SKIP | CTRL_RESUME, note="skip and resume")
        if self.halted:
            self.head = (self.head + 1) % self.ring_size
        self.halted = False
        self.advance(outcomes)

    def check_alarms(self):
        self.rd("ALARM", self.alarm, 0xFF03)
        self.act("ALARMS", 1 if self.alarm & ALM_CE else 0, 1 if self.alarm & ALM_UE else 0)

    def clear_alarms(self):
        if self.alarm:
            self.wr("ALARM", self.alarm, note="clear alarms")
        self.alarm = 0
        self.act("ALARMS", 0, 0)

    def counter(self, name, low, high=NO_LIMIT):
        self.act("CNT", COUNTERS.index(name), low, high, note=name)

    def clear_counters(self):
        self.wr("CTRL", CTRL_ENABLE | CTRL_CNTCLR, note="clear counters")
        self.rows = 0

    def inject(self, target, addr, bit0, bit1=None):
        value = 1 | (2 if target == "acc" else 0) | (4 if bit1 is not None else 0)
        value |= (bit0 & 0x7F) << 8 | ((bit1 or 0) & 0x7F) << 16
        self.wr("INJ_ADDR", addr)
        self.wr("INJ_CTRL", value)
        self.engine.inj = {"target": target == "acc", "addr": addr, "double": bit1 is not None}

    def reset(self, cycles=5, first_read="ID", first_expect=ID_VALUE, engine_only=False):
        """Global reset: the engine's registers and queues, not DRAM. With
        engine_only the memory model keeps its queues as well."""
        self.act("RESET", cycles, CSR[first_read] | (1 << 16 if engine_only else 0), first_expect)
        self.fatal = False
        e = self.engine
        e.spm[:] = 0
        e.spm_undef[:] = False
        e.spm_poison.clear()
        e.inj = None
        self.irq_status = 0
        self.alarm = 0
        self.last_job = 0
        self.last_cause = 0
        self.err_info = 0
        self.err = None
        self.halted = False
        self.enabled = False
        self.head = self.tail = 0
        self.rows = 0
        self.irq_enable = IRQ_DONE | IRQ_ERROR | IRQ_ALARM_UE | IRQ_FATAL
        for reg in ("CTRL", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD",
                    "RING_TAIL", "IRQ_STATUS", "IRQ_ENABLE", "LAST_JOB", "ERR_INFO",
                    "ALARM", "LAST_CAUSE", "INJ_CTRL", "SCRUB_CTRL", "SCRUB_ROW",
                    "SCRUB_SWEEPS", "SCRUB_UE"):
            self.rd(reg, 0)
        self.act("ALARMS", 0, 0)
        self.scrub_init()

    # background scrub
    def scrub_init(self):
        """Scrub state after reset. The zero-fill rewrites every word, so the
        flips and the table of reported words are gone too."""
        self.scrub_rows = self.spm_bytes // 32
        self.scrub_enabled = False
        self.scrub_interval = 0
        self.scrub_sweeps = 0
        self.scrub_ue_reg = 0
        self.scrub_ce_count = 0
        self.scrub_ue_count = 0
        self.engine.spm_flips.clear()
        self.engine.scrub_table.clear()

    def scrub(self, enable=1, interval=1, note=""):
        """Writes SCRUB_CTRL and returns the cycles from one scrub read to the next."""
        self.wr("SCRUB_CTRL", (1 if enable else 0) | (interval & 0xFFFF) << 16,
                note=note or "scrub %s, interval %d" % ("on" if enable else "off", interval))
        self.scrub_enabled = bool(enable)
        self.scrub_interval = interval & 0xFFFF
        return self.scrub_period()

    def scrub_period(self, interval=None):
        interval = self.scrub_interval if interval is None else interval
        return max(interval or 1, SCRUB_TURN)

    def scrub_sweep_cycles(self, interval=None):
        return self.scrub_rows * self.scrub_period(interval)

    def spm_flip(self, byte_addr, bit0, bit1=None):
        """Flips code bits of the 64-bit word at byte_addr in the RAM itself,
        between jobs (data 63:0, check bits 71:64). One flipped bit leaves
        the word correctable and two make it uncorrectable, so a job that
        reads it expects ECC_UE. A job that reads a word with one flipped bit
        finds a corrected error, which the test expects itself."""
        word = (byte_addr % self.spm_bytes) >> 3
        bits = {bit0} ^ ({bit1} if bit1 is not None else set())
        self.act("SPMFLIP", word << 3, bit0, bit1 | 1 << 31 if bit1 is not None else 0,
                 note="flip word %05x bits %s" % (word << 3, sorted(bits)))
        flips = self.engine.spm_flips.get(word, set()) ^ bits
        if flips:
            self.engine.spm_flips[word] = flips
        else:
            self.engine.spm_flips.pop(word, None)
        if len(flips) > 2:
            raise ValueError("more than two flipped bits in word %05x" % (word << 3))
        if len(flips) == 2:
            self.engine.spm_poison.add(word)
        else:
            self.engine.spm_poison.discard(word)

    def read_corrects(self, *byte_addrs):
        """The next job to end reads these words, each with one flipped bit,
        corrects them and writes them back, and raises alarm_ce."""
        for addr in byte_addrs:
            word = (addr % self.spm_bytes) >> 3
            if len(self.engine.spm_flips.get(word, ())) != 1:
                raise ValueError("word %05x holds no single flipped bit" % (word << 3))
            del self.engine.spm_flips[word]
        self.engine.events.append("ce")

    def spm_code(self, byte_addr, data=None):
        """The clean 72-bit code word that the model expects at byte_addr."""
        word = (byte_addr % self.spm_bytes) >> 3
        if data is None:
            data = int.from_bytes(bytes(self.engine.spm[word * 8:word * 8 + 8]), "little")
        return data | spm_check_bits(data, word) << 64

    def spm_peek(self, byte_addr, expect_code=None, expect_data=None, note=""):
        """Checks a stored word through the backdoor: its data bits against
        expect_data (the model's data by default), and all 72 code bits when
        expect_code is given (spm_code gives the clean one)."""
        word = (byte_addr % self.spm_bytes) >> 3
        if expect_data is None:
            if expect_code is not None:
                expect_data = expect_code & (1 << 64) - 1
            else:
                if self.engine.spm_undef[word * 8:word * 8 + 8].any():
                    raise ValueError("peek of word %05x, which the model does not know" % (word << 3))
                expect_data = int.from_bytes(bytes(self.engine.spm[word * 8:word * 8 + 8]), "little")
        check = 0 if expect_code is None else (expect_code >> 64 & 0xFF) | 1 << 8
        self.act("SPMPEEK", word << 3, expect_data & 0xFFFFFFFF, expect_data >> 32 & 0xFFFFFFFF,
                 check, note=note or "peek word %05x" % (word << 3))

    def scrub_sweep(self, start_row=0):
        """Expected effect of one sweep from start_row on the flipped words:
        single flips are corrected and counted, double flips are reported
        once and entered in the table while it has room."""
        rows = self.scrub_rows
        words = sorted(self.engine.spm_flips, key=lambda w: (((w >> 2) - start_row) % rows, w))
        for word in words:
            bits = self.engine.spm_flips[word]
            if len(bits) == 1:
                self.scrub_ce_count += 1
                del self.engine.spm_flips[word]
            elif word not in self.engine.scrub_table:
                self.scrub_ue_count += 1
                if not self.scrub_ue_reg & SCRUB_UE_VALID:
                    self.scrub_ue_reg = (self.scrub_ue_reg & SCRUB_UE_FULL) | SCRUB_UE_VALID | word << 3
                if len(self.engine.scrub_table) < SCRUB_UE_ENTRIES:
                    self.engine.scrub_table.append(word)
                self.irq_status |= IRQ_SCRUB_UE | IRQ_ALARM_UE
                self.alarm |= ALM_UE | ALM_SCRUB_UE
        if len(self.engine.scrub_table) == SCRUB_UE_ENTRIES:
            self.scrub_ue_reg |= SCRUB_UE_FULL
        else:
            self.scrub_ue_reg &= ~SCRUB_UE_FULL
        self.scrub_sweeps += 1

    def scrub_clear_ue(self):
        """Clears SCRUB_UE.VALID, which leaves ADDR as it was."""
        self.wr("SCRUB_UE", SCRUB_UE_VALID, note="clear SCRUB_UE.VALID")
        self.scrub_ue_reg &= ~SCRUB_UE_VALID

    def check_scrub(self, counters=True):
        """SWEEPS, SCRUB_UE and the scrub counters against the model. The
        scrub must be idle or stopped for the counters to hold still."""
        self.rd("SCRUB_SWEEPS", self.scrub_sweeps & 0xFFFFFFFF)
        self.rd("SCRUB_UE", self.scrub_ue_reg)
        if counters:
            self.counter("SCRUB_CE", self.scrub_ce_count, self.scrub_ce_count)
            self.counter("SCRUB_UE", self.scrub_ue_count, self.scrub_ue_count)

    # exact-time CSR reads
    def mark(self, note=""):
        """Marks the current cycle for rd_at."""
        self.act("MARK", note=note or "mark")

    def rd_at(self, cycles, reg, expect=None, mask=0xFFFFFFFF, low=None, high=None,
              since=None, modulo=None, keep=None, keep_rise=False, offset_from=None, note=""):
        """Reads a CSR with its AR handshake exactly cycles after the mark
        (or at once with cycles None) and checks it in one of three ways:
        equal to expect under mask; within low to high; or, with since (a
        slot), its rise over the value kept in that slot, modulo a power of
        two (2^32 by default), within low to high, with the value itself below
        the modulus. keep stores the value read
        in a slot (0 to 7) for a later since, and a read may only keep.
        keep_rise keeps the rise over since instead, and offset_from (a slot)
        makes low and high of a rise offsets from the value kept there, so
        two rises can be compared."""
        addr = CSR[reg] if isinstance(reg, str) else reg
        if since is not None:
            mode, slot = 2, since
            if keep is not None and keep != since:
                raise ValueError("since and keep name one slot")
            if low is None:
                if not keep_rise:
                    raise ValueError("rd_at checks nothing")
                mode, low = 3, 0
            b, c = low, low if high is None else high
        elif low is not None:
            mode, slot = 1, keep or 0
            b, c = low, high
        elif expect is not None:
            mode, slot = 0, keep or 0
            b, c = expect, mask
        elif keep is not None:
            mode, slot, b, c = 3, keep, 0, 0
        else:
            raise ValueError("rd_at checks nothing")
        bits = 0
        if modulo is not None:
            bits = modulo.bit_length() - 1
            if modulo != 1 << bits or not 0 < bits < 32:
                raise ValueError("modulo must be a power of two below 2^32")
        flags = slot << 12 | (1 << 15 if keep is not None else 0) | mode << 16 | bits << 18
        flags |= 1 << 23 if cycles is None else 0
        if keep_rise:
            if since is None:
                raise ValueError("keep_rise needs since")
            flags |= 1 << 15 | 1 << 24
        if offset_from is not None:
            if since is None:
                raise ValueError("offset_from needs since")
            flags |= offset_from << 25 | 1 << 28
            b, c = b & 0xFFFFFFFF, c & 0xFFFFFFFF
        self.act("RDAT", addr | flags, b, c, cycles or 0, note=note or str(reg))

    def counter_addr(self, name):
        """Low word of a counter, for rd_at."""
        return CSR["CNT_BASE"] + 8 * COUNTERS.index(name)

    # faults and safety events
    def fault(self, site, bit=0, cycles=1, mode="upset", note="", trigger=None, delay=0):
        """Drives a fault site from the testbench just after the next clock edge.
        With a trigger the fault waits in the background for the first cycle
        of that event and then delay cycles more, and fault_off(site) fails
        if it is still waiting."""
        code = FAULT_MODES[mode] | (TRIGGERS[trigger] << 2 if trigger else 0)
        self.act("FAULT", SITES[site] | code << 8, bit | delay << 16, cycles,
                 note=note or "%s %s bit %d%s" % (site, mode, bit,
                                                  " at %s + %d" % (trigger, delay) if trigger else ""))

    def fault_off(self, site):
        self.act("FAULTOFF", SITES[site], note="release " + site)

    def wait_event(self, kind, count=1, detail=0, timeout=200000, note=""):
        """wbeat: beat count of a burst detail beats long; bresp, desc: the
        count-th handshake from now; counter: counter detail reaches count."""
        self.act("WAITEV", EVENTS[kind], count, detail, timeout, note=note or kind)

    def watch_events(self, *names):
        """Clears the event monitor and watches for the named safety events together."""
        mask = 0
        for name in names:
            mask |= SAFETY_EVENTS[name]
        self.act("EVCLR", mask, note="watch " + " ".join(names))

    def check_events(self, each, together):
        """Each watched event was seen in each cycles since watch_events, and
        all of them in together cycles."""
        self.act("EVCHK", each, together, note="safety events")

    def rd_set(self, reg, values, mask, note=""):
        """The field under mask must be one of values."""
        allowed = 0
        for value in values:
            allowed |= 1 << value
        self.act("RDSET", CSR[reg] if isinstance(reg, str) else reg, allowed, mask,
                 note=note or str(reg))

    def run_jobs(self, *descs, outcomes=None):
        """Submit, ring the doorbell, wait for the interrupt and check the ring."""
        indices = self.submit(*descs)
        self.doorbell(outcomes=outcomes)
        self.wait_irq()
        self.check_ring()
        return indices

    def expect(self, addr, nbytes):
        """Final DRAM bytes in [addr, addr + nbytes) are compared."""
        self.expect_regions.append((addr, nbytes))

    def finish(self):
        self.act("MEMCHK")
        self.act("END")

    # output files
    def write(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        write_image(os.path.join(outdir, "dram.hex"), self.init_image)
        with open(os.path.join(outdir, "actions.hex"), "w") as hexfile, \
                open(os.path.join(outdir, "actions.txt"), "w") as text:
            for code, args, op, note in self.actions:
                hexfile.write("%08x%08x%08x%08x%08x\n" % (code, *args))
                text.write("%-10s %s  %s\n" % (op, " ".join("%08x" % a for a in args), note))
        records = 0
        e = self.engine
        with open(os.path.join(outdir, "expect.hex"), "w") as out:
            for addr, nbytes in self.expect_regions:
                first = (addr - DRAM_BASE) // BEAT
                last = (addr + nbytes - 1 - DRAM_BASE) // BEAT
                for beat in range(first, last + 1):
                    lo = beat * BEAT
                    mask = 0
                    for byte in range(BEAT):
                        a = lo + byte + DRAM_BASE
                        if addr <= a < addr + nbytes and not e.dram_undef[lo + byte]:
                            mask |= 1 << byte
                    if not mask:
                        continue
                    data = bytes(e.dram[lo:lo + BEAT])[::-1].hex()
                    out.write("%08x%04x%s\n" % (beat, mask, data))
                    records += 1
            out.write("ffffffff%04x%s\n" % (0, "0" * 32))
        with open(os.path.join(outdir, "summary.txt"), "w") as out:
            out.write("test %s build %s actions %d expect_beats %d rows %d\n"
                      % (self.name, self.build, len(self.actions), records, self.rows))
        return records


# Scrub reruns of the release tests
class ScrubEngine(Engine):
    """Follows the scratchpad words that the scrub may find bad. The scrub
    leaves alone only the word that the last injection was taken on, and only
    until a port reads or writes it."""

    def __init__(self, build):
        super().__init__(build)
        self.flipped = set()
        self.protected = None
        self.exposed_seen = False

    def exposed(self):
        return (self.flipped | self.spm_poison | set(self.spm_flips)) - {self.protected}

    def _touch(self, first, last):
        self.flipped = {word for word in self.flipped if not first <= word <= last}
        if self.protected is not None and first <= self.protected <= last:
            self.protected = None

    def _spm_written(self, addr, nbytes):
        first, last = addr >> 3, (addr + nbytes - 1) >> 3
        inj = self.inj
        word = inj["addr"] >> 3 if inj and not inj["target"] else None
        self._touch(first, last)
        super()._spm_written(addr, nbytes)
        if word is not None and first <= word <= last:
            if not inj["double"]:
                self.flipped.add(word)
            self.protected = word
        self.exposed_seen |= bool(self.exposed())

    # Every word of the regions counts as read, also behind the word that
    # fails the job, so a bad word is taken as exposed rather than missed.
    def _ue_check(self, regions):
        for addr, size in regions:
            self._touch(addr >> 3, (addr + size - 1) >> 3)
        self.exposed_seen |= bool(self.exposed())
        return super()._ue_check(regions)


class ScrubRerun(Test):
    """A case run with the scrub enabled at INTERVAL 1 from bring-up, with the
    events and results of the plain case. While a bad word other than the
    one just injected is in the scratchpad, the scrub could correct or
    report it first, so the scrub is paused from the doorbell of the job
    that leaves such a word until the interrupt after it is gone."""

    def __init__(self, name, build, seed):
        super().__init__(name, build, seed)
        self.engine = ScrubEngine(build)
        self.engine.rows_issued = 0
        self.scrub_on = False
        self.scrub_paused = False
        self.scrub_pauses = 0

    def setup(self, *args, **kwargs):
        super().setup(*args, **kwargs)
        self.scrub(enable=1, interval=1)
        self.scrub_on = True
        self.scrub_paused = False

    def reset(self, *args, **kwargs):
        super().reset(*args, **kwargs)
        self.engine.flipped.clear()
        self.engine.protected = None
        self.scrub_on = False
        self.scrub_paused = False

    def advance(self, outcomes=None):
        trigger = len(self.actions) - 1
        e = self.engine
        e.exposed_seen = bool(e.exposed())
        super().advance(outcomes)
        if self.scrub_on and not self.scrub_paused and e.exposed_seen:
            # the pause goes in ahead of the doorbell or CTRL write that started these jobs
            mark = len(self.actions)
            self.scrub(enable=0, interval=1, note="scrub paused, a bad word can be found")
            pause = self.actions[mark:]
            del self.actions[mark:]
            self.actions[trigger:trigger] = pause
            self.scrub_paused = True
            self.scrub_pauses += 1

    def wait_irq(self, *args, **kwargs):
        super().wait_irq(*args, **kwargs)
        if self.scrub_paused and not self.engine.exposed():
            self.scrub(enable=1, interval=1, note="scrub resumed")
            self.scrub_paused = False

    def close(self):
        """Checks that the scrub ran and reported nothing, ahead of the final END."""
        ends = [number for number, action in enumerate(self.actions) if action[2] == "END"]
        if not ends:
            raise ValueError("the case has no END action")
        if self.scrub_pauses and any(action[2] == "SKIPIF" for action in self.actions):
            raise ValueError("a scrub pause would shift the actions that SKIPIF counts")
        tail = self.actions[ends[-1]:]
        del self.actions[ends[-1]:]
        if self.scrub_paused and not self.engine.exposed():
            self.scrub(enable=1, interval=1, note="scrub resumed")
            self.scrub_paused = False
        if self.scrub_on and not self.scrub_paused:
            self.wait(64)
            self.rd("SCRUB_CTRL", 1 | 1 << 16, note="scrub still enabled")
            self.counter("SCRUB_READS", 1)
        else:
            self.rd("SCRUB_CTRL", 1 << 16 if self.scrub_on else 0, note="scrub stopped")
        self.counter("SCRUB_UE", 0, 0)
        self.rd("SCRUB_UE", 0, 1 << 31, note="no scrub report")
        self.actions += tail


def write_image(path, image):
    beats = image.reshape(-1, BEAT)
    nonzero = np.flatnonzero(beats.any(axis=1))
    with open(path, "w") as out:
        previous = None
        for beat in nonzero:
            if previous is None or beat != previous + 1:
                out.write("@%x\n" % beat)
            out.write(bytes(beats[beat])[::-1].hex() + "\n")
            previous = beat


def load_case(name, casedir):
    path = os.path.join(casedir, name + ".py")
    spec = importlib.util.spec_from_file_location("case_" + name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# A listed name is a case followed by variants, as in ecc_ce_corrected+scrub
VARIANTS = {"scrub": ScrubRerun}


def generate(name, build, outdir, casedir):
    case_name, *variants = name.split("+")
    unknown = [variant for variant in variants if variant not in VARIANTS]
    if unknown or len(variants) > 1:
        raise ValueError("variants %s: one of %s expected" % ("+".join(variants),
                                                              ", ".join(sorted(VARIANTS))))
    case = load_case(case_name, casedir)
    test = (VARIANTS[variants[0]] if variants else Test)(name, build, case.SEED)
    case.build(test)
    if variants:
        test.close()
    records = test.write(outdir)
    return test, records


def main():
    sys.dont_write_bytecode = True
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True)
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                        "..", "tests", "cases"))
    args = parser.parse_args()
    test, records = generate(args.test, args.build, args.out, args.cases)
    print("model %s %s: %d actions, %d expected beats" % (args.test, args.build,
                                                         len(test.actions), records))


if __name__ == "__main__":
    main()
