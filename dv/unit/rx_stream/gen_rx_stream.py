#!/usr/bin/env python3
# ============================================================================
# gen_rx_stream.py : receive stream engine test vectors and expectations
# ============================================================================
"""Router beats, GCM messages (from the cryptography package) and expected
releases of one test case, written as text files for the testbench."""

import argparse
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

# ----------------------------------------------------------------------------
# Build sizes
# ----------------------------------------------------------------------------
BUILDS = {
    "large": dict(data_w=512, seg_n=2, func_w=6, func_n=64, stream_n=16, stream_w=4, tag_w=7),
    "small": dict(data_w=256, seg_n=1, func_w=4, func_n=16, stream_n=4, stream_w=2, tag_w=5),
}

KIND_MRD, KIND_MWR, KIND_CFGRD, KIND_CPL, KIND_CPLD, KIND_MSG = 0, 1, 2, 4, 5, 6
DISP_DELIVER, DISP_UR, DISP_CA, DISP_DROP = 0, 1, 2, 3
DEST_P, DEST_NP, DEST_CPL = 0, 1, 2
SFAIL_TAG, SFAIL_COUNTER, SFAIL_EXHAUST, SFAIL_KEY = 1, 2, 3, 5
EVT_UNX_CPL, EVT_POISON, EVT_IDE, EVT_RX_UR, EVT_RX_CA = 3, 5, 7, 9, 10
CPL_UR, CPL_CRS, CPL_CA = 1, 2, 4
SUB_OF_KIND = {KIND_MWR: 0, KIND_MSG: 0, KIND_MRD: 1, KIND_CFGRD: 1, KIND_CPLD: 2, KIND_CPL: 2}

# Header record fields: (low bit, width)
HDR = dict(KIND=(0, 4), H4=(4, 1), PFX=(5, 1), BAD=(6, 1), DATA=(7, 1), LEN=(8, 10),
           FBE=(18, 4), LBE=(22, 4), TC=(26, 3), ATTR=(29, 3), REQID=(34, 16), TAG=(50, 8),
           ADDR=(58, 64), CPLID=(122, 16), CPLST=(138, 3), BCNT=(141, 12), LADDR=(153, 7),
           STREAM=(178, 8), SUB=(186, 2), KSET=(188, 1), DISC=(189, 1), CTR=(190, 64),
           RAW=(254, 128), PFXRAW=(382, 32), TOTAL_DW=(414, 11))
HDR_W = 425


def put(rec, name, value):
    low, width = HDR[name]
    return rec | ((value & ((1 << width) - 1)) << low)


def le_hex(data, nbytes):
    """Hex of a byte string with byte 0 in the least significant position."""
    value = int.from_bytes(bytes(data).ljust(nbytes, b"\0"), "little")
    return "%x" % value


def dw_of(data):
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


# ----------------------------------------------------------------------------
# TLP construction
# ----------------------------------------------------------------------------
class Tlp:
    pass


def make_header(t):
    """Standard TLP header bytes in wire order."""
    length = t.len_dw & 0x3FF
    if t.kind == KIND_MWR:
        fmt_type = 0x60 if t.h4 else 0x40
    elif t.kind == KIND_MRD:
        fmt_type = 0x20 if t.h4 else 0x00
    elif t.kind == KIND_CPLD:
        fmt_type = 0x4A
    elif t.kind == KIND_CPL:
        fmt_type = 0x0A
    elif t.kind == KIND_CFGRD:
        fmt_type = 0x04
    else:
        fmt_type = 0x70 if t.data else 0x30
    b = bytearray(16 if t.h4 else 12)
    b[0] = fmt_type
    b[1] = (t.tc << 4) | ((t.attr >> 2) << 2)
    b[2] = (t.ep << 6) | ((t.attr & 3) << 4) | (length >> 8)
    b[3] = length & 0xFF
    if t.kind in (KIND_CPLD, KIND_CPL):
        b[4:6] = (0x0100).to_bytes(2, "big")
        b[6] = (t.cplst << 5) | ((t.bcnt >> 8) & 0xF)
        b[7] = t.bcnt & 0xFF
        b[8:10] = t.reqid.to_bytes(2, "big")
        b[10] = t.tag
        b[11] = t.laddr & 0x7F
    elif t.kind == KIND_CFGRD:
        b[4:6] = t.reqid.to_bytes(2, "big")
        b[6] = t.tag
        b[7] = t.fbe
        b[8:10] = t.func.to_bytes(2, "big")
    else:
        b[4:6] = t.reqid.to_bytes(2, "big")
        b[6] = t.tag
        b[7] = (t.lbe << 4) | t.fbe
        if t.h4:
            b[8:16] = t.addr.to_bytes(8, "big")
        else:
            b[8:12] = (t.addr & 0xFFFFFFFF).to_bytes(4, "big")
    return bytes(b)


def build_tlp(cfg, t, keys):
    """Fill wire DWs, header record and the GCM message of one TLP."""
    hdr = make_header(t)
    t.hdr_bytes = hdr
    payload = t.payload if t.data else b""
    rec = 0
    rec = put(rec, "KIND", t.kind)
    rec = put(rec, "H4", t.h4)
    rec = put(rec, "PFX", t.pfx)
    rec = put(rec, "DATA", t.data)
    rec = put(rec, "LEN", t.len_dw)
    rec = put(rec, "FBE", t.fbe)
    rec = put(rec, "LBE", t.lbe)
    rec = put(rec, "TC", t.tc)
    rec = put(rec, "ATTR", t.attr)
    rec = put(rec, "REQID", t.reqid)
    rec = put(rec, "TAG", t.tag)
    rec = put(rec, "ADDR", t.addr)
    rec = put(rec, "CPLST", t.cplst)
    rec = put(rec, "BCNT", t.bcnt)
    rec = put(rec, "LADDR", t.laddr)
    rec = put(rec, "RAW", int.from_bytes(hdr.ljust(16, b"\0"), "little"))
    t.msg = None
    if t.pfx:
        pfx0 = bytes([0x9E, t.stream, (t.sub << 6) | (t.kset << 5) | (t.disc << 4), 0])
        pfx0_clear = bytes([0x9E, t.stream, (t.sub << 6) | (t.kset << 5), 0])
        ctr = t.ctr.to_bytes(8, "big")
        iv = pfx0_clear + ctr
        aad = pfx0_clear + hdr
        key = keys[t.key]
        sealed = AESGCM(key).encrypt(iv, payload, aad)
        ct, tag = sealed[:len(payload)], sealed[len(payload):]
        if t.disc:
            h = Cipher(algorithms.AES(key), modes.ECB()).encryptor().update(b"\0" * 16)
            tag = bytes(a ^ b for a, b in zip(tag, h))
        keystream = bytes(a ^ b for a, b in zip(ct, payload))
        wire_tag = bytes(tag)
        if t.corrupt:
            wire_tag = bytes([wire_tag[0] ^ 0x01]) + wire_tag[1:]
        wire = pfx0 + ctr + hdr + ct + wire_tag
        t.msg = dict(key=t.key, iv=iv, disc=t.disc, aad=aad, ct=ct, ks=keystream, tag=tag,
                     check=int(t.cut == 0 and t.short == 0))
        rec = put(rec, "STREAM", t.stream)
        rec = put(rec, "SUB", t.sub)
        rec = put(rec, "KSET", t.kset)
        rec = put(rec, "DISC", t.disc)
        rec = put(rec, "CTR", t.ctr)
        rec = put(rec, "PFXRAW", int.from_bytes(pfx0, "little"))
    else:
        wire = hdr + payload
    rec = put(rec, "TOTAL_DW", len(wire) // 4)
    t.rec = rec
    t.dws = dw_of(wire)
    # malformed frames: cut short after the header, or running past the tag
    if t.cut:
        t.dws = t.dws[:t.cut]
    if t.short:
        t.dws = t.dws[:-t.short]
    # a stream frame within one segment is dropped before decryption
    t.runt = int(t.pfx and len(t.dws) <= 8)
    if t.extra:
        t.dws = t.dws + [0x5A5A0000 | i for i in range(t.extra)]


# ----------------------------------------------------------------------------
# Case generation
# ----------------------------------------------------------------------------
class Case:
    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.rng = rng
        self.tlps = []
        self.keys = {}
        self.ctr = {}
        self.ctr_start = {}
        self.key_valid = set()
        self.active = set()
        self.rows_per_slot = 4096 // cfg["data_w"]
        self.row_bytes = cfg["data_w"] // 8
        self.next_tag = 0

    def key_index(self, stream, sub, kset):
        return (stream << 3) | (sub << 1) | kset

    def load_key(self, stream, sub, kset, start):
        k = self.key_index(stream, sub, kset)
        self.keys[k] = bytes(self.rng.randrange(256) for _ in range(32))
        self.ctr[k] = start
        self.ctr_start[k] = start
        self.key_valid.add(k)

    def set_start(self, k, start):
        self.ctr[k] = start
        self.ctr_start[k] = start

    def tlp(self, kind, stream=None, disp=DISP_DELIVER, length=None, kset=0, disc=0,
            corrupt=0, ctr=None, func=None, gap=0, relaxed=0, key_bad=False, cut=0, extra=0,
            short=0, ep=0, cplst=0, report=None):
        cfg = self.cfg
        rng = self.rng
        t = Tlp()
        t.kind = kind
        t.disp = disp
        # The router leaves the poison bit and status of a completion to this
        # engine only when the completion matched its tag and was not claimed
        if report is None:
            report = int(kind != KIND_CPLD or (disp != DISP_DELIVER and bool(ep or cplst)))
        t.report = report
        t.gap = gap
        t.cut = cut
        t.extra = extra
        t.short = short
        t.bad = int(bool(cut or extra or short))
        t.func = rng.randrange(cfg["func_n"]) if func is None else func
        t.pfx = int(stream is not None)
        t.stream = stream if stream is not None else 0
        t.sub = SUB_OF_KIND[kind]
        t.kset = kset
        t.disc = disc
        t.corrupt = corrupt
        t.tc = rng.randrange(8)
        t.attr = (rng.randrange(2) << 2) | (relaxed << 1) | rng.randrange(2)
        t.reqid = rng.randrange(1 << 16)
        t.tag = rng.randrange(256)
        t.ep = ep
        t.cplst = cplst
        t.bcnt = 0
        t.laddr = 0
        t.h4 = 0
        t.fbe = 0xF
        t.lbe = 0xF
        t.row = 0
        if kind == KIND_MWR:
            t.len_dw = length or rng.randrange(1, 65)
            t.h4 = rng.randrange(2)
            t.addr = rng.randrange(1 << 14) * 4 + (0 if t.func else rng.randrange(16) << 16)
            if t.h4:
                t.addr |= rng.randrange(1, 1 << 16) << 32
            t.fbe = rng.randrange(1, 16)
            t.lbe = rng.randrange(1, 16) if t.len_dw > 1 else 0
            t.dest = DEST_P
        elif kind == KIND_MRD:
            t.len_dw = length or rng.randrange(1, 129)
            t.h4 = rng.randrange(2)
            t.addr = rng.randrange(1 << 13) * 4
            if t.h4:
                t.addr |= rng.randrange(1, 1 << 16) << 32
            t.fbe = rng.randrange(1, 16)
            t.lbe = rng.randrange(1, 16) if t.len_dw > 1 else 0
            t.dest = DEST_NP
        elif kind == KIND_CPLD:
            # a completion that covers whole rows except at the ends of a read
            rb = self.row_bytes
            t.len_dw = length or rng.choice([1, 2, 5, 8, 16, 16, 32, 48, 64])
            nbytes = t.len_dw * 4
            start = rng.randrange(0, 512 - nbytes + 1, 4)
            if rng.randrange(2):
                start = (start // rb) * rb
            t.tag = self.next_tag % (1 << cfg["tag_w"])
            self.next_tag += 1
            t.laddr = start & 0x7F
            t.bcnt = nbytes
            t.row = t.tag * self.rows_per_slot + start // rb
            t.slot_off = start
            t.addr = 0
            t.fbe = 0
            t.lbe = 0
            t.dest = DEST_CPL
        elif kind == KIND_CFGRD:
            t.len_dw = 1
            t.addr = 0
            t.lbe = 0
            t.dest = DEST_NP
        elif kind == KIND_MSG:
            t.len_dw = length or 0
            t.addr = 0
            t.fbe = 0
            t.lbe = 0
            t.dest = DEST_P
        t.data = int(kind in (KIND_MWR, KIND_CPLD) or (kind == KIND_MSG and t.len_dw > 0))
        if not t.data and kind != KIND_MRD:
            t.len_dw = 0
        t.payload = bytes(rng.randrange(256) for _ in range(4 * t.len_dw)) if t.data else b""
        if t.pfx:
            t.key = self.key_index(t.stream, t.sub, kset)
            if key_bad:
                if t.key not in self.keys:
                    self.keys[t.key] = bytes(32)
                    self.ctr[t.key] = 0
            counted = ctr is None
            if ctr is None:
                ctr = self.ctr.get(t.key, 0)
                self.ctr[t.key] = ctr + 1
            t.ctr = ctr & ((1 << 64) - 1)
        build_tlp(cfg, t, self.keys)
        # a malformed or runt stream TLP moves no counter, so the next one
        # carries the same value
        if t.pfx and counted and (t.bad or t.runt):
            self.ctr[t.key] -= 1
        self.tlps.append(t)
        return t


# ----------------------------------------------------------------------------
# Reference behaviour
# ----------------------------------------------------------------------------
def log_order(header):
    """Header bytes as the AER header log holds them: byte 0 in bits [31:24]
    of DW 0, and DW 3 zero for a 3 DW header."""
    data = header.ljust(16, b"\0")
    words = [int.from_bytes(data[4 * n:4 * n + 4], "big") for n in range(4)]
    if not (data[0] >> 5) & 1:
        words[3] = 0
    return sum(word << (32 * n) for n, word in enumerate(words))


def stream_event(t, inactive, was_failed, cause, good):
    """Error event code of a stream TLP at its verdict, or None."""
    if t.bad or t.runt:
        return None
    if inactive or cause is not None:
        return EVT_IDE
    if was_failed or not good or t.disc or not t.report:
        return None
    if t.ep:
        return EVT_POISON
    if t.kind in (KIND_CPL, KIND_CPLD) and t.cplst == CPL_CRS:
        return EVT_UNX_CPL
    if t.kind in (KIND_CPL, KIND_CPLD) and t.cplst == CPL_CA:
        return EVT_RX_CA
    if t.kind in (KIND_CPL, KIND_CPLD) and t.cplst != 0:
        return EVT_RX_UR
    return None


def evaluate(case):
    expect_p, expect_np, expect_cv, expect_sf, msgs = [], [], [], [], []
    expect_ev = []
    failed = set()
    exp = dict(case.ctr_start)
    exhausted = set()
    pcount = 0
    discards = 0
    credits = [0, 0, 0, 0]
    for t in case.tlps:
        t.p_index = -1
        t.cv_index = -1
        t.np_index = -1
        if t.kind in (KIND_MWR, KIND_MSG):
            credits[0] += 1
            credits[1] += (t.len_dw + 3) // 4 if t.data else 0
        elif t.kind in (KIND_MRD, KIND_CFGRD):
            credits[2] += 1
        good = True
        if t.pfx and t.runt:
            good = False
        elif t.pfx and t.kind == KIND_CFGRD:
            good = False
        elif t.pfx and t.stream >= case.cfg["stream_n"]:
            good = False
            if not t.bad:
                expect_ev.append((t.func, EVT_IDE, log_order(t.hdr_bytes)))
        elif t.pfx:
            msgs.append(t.msg)
            s = t.stream
            cause = None
            inactive = s not in case.active
            was_failed = s in failed
            if s not in case.active:
                good = False
            elif s in failed:
                good = False
            elif t.key not in case.key_valid:
                cause = SFAIL_KEY
            elif t.key in exhausted:
                cause = SFAIL_EXHAUST
            elif t.ctr != exp.get(t.key):
                cause = SFAIL_COUNTER
            elif not t.bad:
                exp[t.key] = (t.ctr + 1) & ((1 << 64) - 1)
                if t.ctr == (1 << 64) - 1:
                    exhausted.add(t.key)
                if t.corrupt:
                    cause = SFAIL_TAG
            if cause is not None:
                good = False
                failed.add(s)
                expect_sf.append((s, cause))
            if good and t.disc and not t.bad:
                discards += 1
            code = stream_event(t, inactive, was_failed, cause, good)
            if code is not None:
                expect_ev.append((t.func, code, log_order(t.hdr_bytes)))
        deliver = good and not t.bad and not (t.pfx and t.disc) and t.disp == DISP_DELIVER
        if t.disp == DISP_DELIVER and t.kind == KIND_MWR and deliver:
            t.p_index = len(expect_p)
            expect_p.append(t)
            pcount += 1
        elif t.disp == DISP_DELIVER and t.kind == KIND_MRD and deliver:
            t.np_index = len(expect_np)
            t.seq = pcount & 0xFFFF
            expect_np.append(t)
        elif t.disp == DISP_DELIVER and t.kind in (KIND_CPLD, KIND_CPL):
            t.cv_index = len(expect_cv)
            t.ok = int(deliver)
            t.seq = pcount & 0xFFFF
            expect_cv.append(t)
    return expect_p, expect_np, expect_cv, expect_sf, expect_ev, msgs, discards, credits


# ----------------------------------------------------------------------------
# Beat packing
# ----------------------------------------------------------------------------
def pack(case):
    cfg = case.cfg
    seg_n = cfg["seg_n"]
    dw_n = 8 * seg_n
    beats = []
    cur = None
    seg = 0
    for t in case.tlps:
        if cur is not None and (t.gap or seg >= seg_n):
            beats.append(cur)
            cur = None
        if cur is None:
            cur = dict(gap=t.gap, dws=[0] * dw_n, sop=0, eop=0, ptr=0, hdr=[0] * seg_n,
                       disp=[0] * seg_n, dest=[0] * seg_n, func=[0] * seg_n, row=[0] * seg_n,
                       report=[0] * seg_n, cr=[0, 0, 0, 0], lat_p=-1, lat_c=-1, lat_n=-1, bad=0)
            seg = 0
        cur["sop"] |= 1 << seg
        cur["hdr"][seg] = t.rec
        cur["disp"][seg] = t.disp
        cur["dest"][seg] = t.dest
        cur["func"][seg] = t.func
        cur["row"][seg] = t.row
        cur["report"][seg] = t.report
        if t.kind in (KIND_MWR, KIND_MSG):
            cur["cr"][0] += 1
            cur["cr"][1] += (t.len_dw + 3) // 4 if t.data else 0
        elif t.kind in (KIND_MRD, KIND_CFGRD):
            cur["cr"][2] += 1
        pos = seg * 8
        for i, dw in enumerate(t.dws):
            if pos == dw_n:
                beats.append(cur)
                cur = dict(gap=0, dws=[0] * dw_n, sop=0, eop=0, ptr=0, hdr=[0] * seg_n,
                           disp=[0] * seg_n, dest=[0] * seg_n, func=[0] * seg_n,
                           row=[0] * seg_n, report=[0] * seg_n, cr=[0, 0, 0, 0], lat_p=-1,
                           lat_c=-1, lat_n=-1, bad=0)
                pos = 0
            cur["dws"][pos] = dw
            pos += 1
        last = pos - 1
        cur["eop"] |= 1 << (last // 8)
        cur["bad"] |= t.bad << (last // 8)
        cur["ptr"] |= (last % 8) << (3 * (last // 8))
        if t.pfx and t.p_index >= 0:
            cur["lat_p"] = t.p_index
        if t.pfx and t.cv_index >= 0:
            cur["lat_c"] = t.cv_index
        if t.pfx and t.np_index >= 0:
            cur["lat_n"] = t.np_index
        seg = last // 8 + 1
    if cur is not None:
        beats.append(cur)
    return beats


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def setup_streams(case, streams, start=None):
    rng = case.rng
    for s in streams:
        case.active.add(s)
        for sub in range(3):
            for kset in range(2):
                value = rng.randrange(1 << 64) if start is None else start
                case.load_key(s, sub, kset, value)


def scenario_mixed(case, count):
    rng = case.rng
    n = case.cfg["stream_n"]
    streams = [0, 1, n - 1]
    setup_streams(case, streams)
    for _ in range(count):
        kind = rng.choice([KIND_MWR, KIND_MWR, KIND_MRD, KIND_CPLD, KIND_CPLD, KIND_MSG])
        stream = rng.choice(streams + [None, None])
        disp = DISP_DELIVER
        if kind == KIND_MSG:
            disp = DISP_DROP
            stream = None
        elif rng.randrange(10) == 0:
            disp = DISP_UR if kind == KIND_MRD else DISP_DROP
        case.tlp(kind, stream=stream, disp=disp, kset=rng.randrange(2),
                 gap=rng.choice([0, 0, 0, 1, 3]), relaxed=rng.randrange(2))


def scenario_errors(case, count):
    rng = case.rng
    n = case.cfg["stream_n"]
    streams = list(range(min(n, 4)))
    setup_streams(case, streams)
    # one key set 1 never loaded on stream 1
    for sub in range(3):
        case.key_valid.discard(case.key_index(1, sub, 1))
    # stream 2 sub-stream 0 key set 0 two steps before exhaustion
    case.set_start(case.key_index(2, 0, 0), (1 << 64) - 2)
    if n > 4:
        case.active.discard(5)
    for i in range(count):
        kind = rng.choice([KIND_MWR, KIND_MRD, KIND_CPLD])
        case.tlp(kind, stream=rng.choice([None, 0, 3]), gap=rng.choice([0, 2]))
        if i == count // 6:
            case.tlp(KIND_MWR, stream=0, ep=1, disp=DISP_DROP)
            case.tlp(KIND_MRD, stream=0, ep=1, disp=DISP_UR)
            case.tlp(KIND_MWR, stream=None, ep=1, disp=DISP_DROP)
            case.tlp(KIND_CPLD, stream=3, cplst=CPL_UR, length=1, disp=DISP_DROP)
            case.tlp(KIND_CPLD, stream=3, cplst=CPL_CA, length=1, disp=DISP_DROP)
            case.tlp(KIND_CPLD, stream=3, ep=1, disp=DISP_DROP)
            # poison and status are left to the router when the completion
            # did not match its tag, CRS is unexpected, reserved counts as UR
            case.tlp(KIND_CPLD, stream=3, ep=1, disp=DISP_DROP, report=0)
            case.tlp(KIND_CPLD, stream=3, cplst=CPL_UR, length=1, disp=DISP_DROP, report=0)
            case.tlp(KIND_CPLD, stream=3, cplst=CPL_CRS, length=1, disp=DISP_DROP)
            case.tlp(KIND_CPLD, stream=3, cplst=3, length=1, disp=DISP_DROP)
            # a configuration read on a stream moves no counter, and a stream
            # beyond the build is logged
            case.tlp(KIND_CFGRD, stream=0, ctr=rng.randrange(1 << 64), disp=DISP_UR)
            case.tlp(KIND_MRD, stream=0)
            case.tlp(KIND_MWR, stream=n, key_bad=True, ctr=0, disp=DISP_DROP)
            case.tlp(KIND_MWR, stream=0)
        if i == count // 5:
            case.tlp(KIND_MWR, stream=0, disc=1)
            case.tlp(KIND_CPLD, stream=3, disc=1)
            case.tlp(KIND_MWR, stream=0)
        if i == count // 4:
            case.tlp(KIND_MWR, stream=1, kset=1, key_bad=True)
            case.tlp(KIND_MWR, stream=1, kset=0)
        if i == count // 3:
            case.tlp(KIND_MWR, stream=2, kset=0)
            case.tlp(KIND_MWR, stream=2, kset=0)
            case.tlp(KIND_MWR, stream=2, kset=0, ctr=0)
            case.tlp(KIND_CPLD, stream=2)
        if i == count // 2:
            t = case.tlp(KIND_MWR, stream=3, length=16)
            case.tlp(KIND_MWR, stream=3, ctr=t.ctr + 5)
            case.tlp(KIND_MRD, stream=3)
        if i == (2 * count) // 3:
            case.tlp(KIND_MWR, stream=0, corrupt=1, length=33)
            case.tlp(KIND_MWR, stream=0, length=2)
            case.tlp(KIND_CPLD, stream=None)
            case.tlp(KIND_CPLD, stream=0)
        if i == (3 * count) // 4 and n > 4:
            case.tlp(KIND_MWR, stream=5, key_bad=True)


def scenario_latency(case, count):
    rng = case.rng
    setup_streams(case, [0, 1])
    for i in range(count):
        kind = [KIND_MWR, KIND_CPLD, KIND_MRD][i % 3]
        case.tlp(kind, stream=rng.randrange(2), gap=40,
                 length=rng.choice([1, 2, 3, 8, 16, 17, 31, 64]))


def scenario_tagfail(case, count):
    rng = case.rng
    setup_streams(case, [0, 1])
    for i in range(count):
        kind = rng.choice([KIND_MWR, KIND_CPLD, KIND_MRD])
        case.tlp(kind, stream=1, gap=rng.choice([0, 1]))
        case.tlp(kind, stream=0, corrupt=int(i == count // 2), gap=0)


def scenario_cplfail(case, count):
    rng = case.rng
    n = min(case.cfg["stream_n"], 4)
    setup_streams(case, list(range(n)))
    good = n - 1
    failed = set()
    for i in range(count):
        s = i % (n - 1)
        case.tlp(KIND_CPLD, stream=good, length=rng.choice([1, 8, 16]), gap=rng.choice([0, 2]))
        # a stream completion of several beats whose tag fails, followed at
        # once by a clear completion, a read and another stream completion
        if s not in failed:
            failed.add(s)
            case.tlp(KIND_CPLD, stream=s, corrupt=1, length=rng.choice([16, 32, 48, 64]), gap=0)
        else:
            case.tlp(KIND_CPLD, stream=s, length=rng.choice([8, 16]), gap=0)
        case.tlp(KIND_CPLD, stream=None, length=1, gap=0)
        case.tlp(KIND_MRD, stream=good, gap=0)
        case.tlp(KIND_CPLD, stream=good, length=rng.choice([5, 32, 64]), gap=rng.choice([0, 1]))


def scenario_slow(case, count):
    rng = case.rng
    setup_streams(case, [0, 1])
    for _ in range(10):
        case.tlp(KIND_MRD, stream=rng.choice([None, 0, 1]))
    for _ in range(count):
        kind = rng.choice([KIND_MWR, KIND_CPLD, KIND_CPLD])
        case.tlp(kind, stream=rng.choice([None, 0, 1]), gap=rng.choice([0, 0, 2]))


def scenario_malformed(case, count):
    rng = case.rng
    setup_streams(case, [0, 1])
    for _ in range(count):
        kind = rng.choice([KIND_MWR, KIND_MWR, KIND_MRD, KIND_CPLD])
        stream = rng.choice([None, 0, 1])
        t = case.tlp(kind, stream=stream, gap=rng.choice([0, 0, 1]))
        if rng.randrange(5) == 0:
            case.tlps.pop()
            if stream is not None:
                case.ctr[t.key] -= 1
            total = len(t.dws)
            header_end = (3 if stream is not None else 0) + (4 if t.h4 else 3)
            if rng.randrange(3) and total > header_end + 1:
                case.tlp(kind, stream=stream, gap=t.gap, length=t.len_dw or None,
                         cut=rng.randrange(header_end + 1, total))
            else:
                case.tlp(kind, stream=stream, gap=t.gap, length=t.len_dw or None,
                         extra=rng.randrange(1, 10))


def scenario_frame(case, count):
    """Stream TLPs whose frame is short or long against their Length, each
    followed by a well-formed TLP that carries the same counter, mostly back
    to back, beside other sub-streams and a dropped posted write, which still
    moves its counter."""
    rng = case.rng
    n = case.cfg["stream_n"]
    streams = list(range(n))
    setup_streams(case, streams)
    faults = [dict(short=1), dict(short=2), dict(short=5), dict(extra=1), dict(extra=2)]
    for i in range(count):
        fault = faults[i % len(faults)]
        if i < len(faults):
            # each fault once on a sub-stream of its own, the first on stream 0
            stream, kset, kind, length = i % n, (i // n) % 2, KIND_MWR, 16
        else:
            stream, kset = rng.choice(streams), rng.randrange(2)
            kind = rng.choice([KIND_MWR, KIND_MWR, KIND_MRD, KIND_CPLD])
            length = rng.choice([1, 2, 16, 16, 33, 64]) if kind != KIND_MRD else None
            if rng.randrange(4) == 0:
                fault = dict(short=rng.randrange(1, 3 if length is None else min(12, length + 3)))
        case.tlp(kind, stream=stream, kset=kset, length=length, func=1,
                 gap=rng.choice([0, 0, 1, 4]), **fault)
        if i >= len(faults) and rng.randrange(4) == 0:
            case.tlp(kind, stream=stream, kset=kset, length=length, func=1, gap=0, extra=1)
        if i >= len(faults) and rng.randrange(4) == 0:
            case.tlp(rng.choice([KIND_MWR, KIND_CPLD]), stream=rng.choice(streams + [None]),
                     kset=rng.randrange(2), gap=0)
        if i >= len(faults) and kind == KIND_MWR and rng.randrange(4) == 0:
            case.tlp(KIND_MWR, stream=stream, kset=kset, func=1, gap=0, disp=DISP_DROP)
        case.tlp(kind, stream=stream, kset=kset, length=length, func=1,
                 gap=rng.choice([0, 0, 0, 1, 3]))
        if rng.randrange(3) == 0:
            case.tlp(kind, stream=stream, kset=kset, func=1, gap=0,
                     length=rng.choice([1, 2, 8]) if kind != KIND_MRD else None)


def scenario_rate(case, count):
    """Posted writes and completions of 4 to 256 bytes on every stream, back
    to back, for the engine's throughput at full rate."""
    rng = case.rng
    streams = list(range(case.cfg["stream_n"]))
    setup_streams(case, streams)
    for _ in range(count):
        kind = rng.choice([KIND_MWR, KIND_CPLD])
        case.tlp(kind, stream=rng.choice(streams), kset=rng.randrange(2),
                 length=rng.randrange(1, 65), relaxed=rng.randrange(2))


def scenario_cpl_rate(case, count):
    """256-byte completions on every stream, back to back, as the completions
    of DMA reads arrive at full rate."""
    rng = case.rng
    streams = list(range(case.cfg["stream_n"]))
    setup_streams(case, streams)
    for _ in range(count):
        case.tlp(KIND_CPLD, stream=rng.choice(streams), kset=rng.randrange(2),
                 length=64, relaxed=rng.randrange(2))


SCENARIOS = {
    "rate": (scenario_rate, 2000),
    "cpl_rate": (scenario_cpl_rate, 1000),
    "malformed": (scenario_malformed, 200),
    "frame": (scenario_frame, 150),
    "slow": (scenario_slow, 150),
    "mixed": (scenario_mixed, 400),
    "errors": (scenario_errors, 120),
    "latency": (scenario_latency, 60),
    "tagfail": (scenario_tagfail, 40),
    "cplfail": (scenario_cplfail, 12),
}


# ----------------------------------------------------------------------------
# Output files
# ----------------------------------------------------------------------------
def write_case(case, out_dir, keys):
    cfg = case.cfg
    data_w = cfg["data_w"]
    seg_n = cfg["seg_n"]
    row_w = cfg["tag_w"] + (4096 // data_w).bit_length() - 1
    expect_p, expect_np, expect_cv, expect_sf, expect_ev, msgs, discards, credits = evaluate(case)
    beats = pack(case)
    os.makedirs(out_dir, exist_ok=True)

    def packed(values, width):
        v = 0
        for i, x in enumerate(values):
            v |= (x & ((1 << width) - 1)) << (i * width)
        return v

    with open(os.path.join(out_dir, "beats.txt"), "w") as f:
        for b in beats:
            data = 0
            for i, dw in enumerate(b["dws"]):
                data |= dw << (32 * i)
            f.write("%d %x %x %x %x %x %x %x %x %d %d %d %d %d %d %d %x %x %x\n" % (
                b["gap"], b["sop"], b["eop"], b["ptr"], b["bad"], packed(b["disp"], 2),
                packed(b["dest"], 2), packed(b["func"], cfg["func_w"]),
                packed(b["row"], row_w), b["cr"][0], b["cr"][1], b["cr"][2], b["cr"][3],
                b["lat_p"], b["lat_c"], b["lat_n"], data, packed(b["hdr"], HDR_W),
                packed(b["report"], 1)))
    with open(os.path.join(out_dir, "msgs.txt"), "w") as f:
        for m in msgs:
            f.write("%x %s %d %d %s %d %s %s %s %d\n" % (
                m["key"], le_hex(m["iv"], 12), m["disc"], len(m["aad"]), le_hex(m["aad"], 32),
                len(m["ct"]), le_hex(m["ct"], 512), le_hex(m["ks"], 512), le_hex(m["tag"], 16),
                m["check"]))
    with open(os.path.join(out_dir, "exp_p.txt"), "w") as f:
        for t in expect_p:
            f.write("%x %x %x %x %x %s %x\n" % (
                t.func, t.addr & (0xFFFFF if t.func == 0 else 0xFFFF), t.len_dw, t.fbe, t.lbe,
                le_hex(t.payload, 512), log_order(t.hdr_bytes)))
    with open(os.path.join(out_dir, "exp_np.txt"), "w") as f:
        for t in expect_np:
            f.write("%x %x %x %x %x %x %x %x %x %x %x\n" % (
                t.func, t.addr & (0xFFFFF if t.func == 0 else 0xFFFF), t.len_dw, t.fbe, t.lbe,
                t.reqid, t.tag, t.attr, t.tc, t.seq, log_order(t.hdr_bytes)))
    with open(os.path.join(out_dir, "exp_cv.txt"), "w") as f:
        for t in expect_cv:
            f.write("%x %d %x %d %x %x %x %s\n" % (
                t.tag % (1 << cfg["tag_w"]), t.ok, t.seq, (t.attr >> 1) & 1, t.row,
                (t.slot_off % (data_w // 8)) // 4, t.len_dw, le_hex(t.payload, 512)))
    with open(os.path.join(out_dir, "exp_sf.txt"), "w") as f:
        for s, cause in expect_sf:
            f.write("%x %x\n" % (s, cause))
    with open(os.path.join(out_dir, "exp_ev.txt"), "w") as f:
        for func, code, header in expect_ev:
            f.write("%x %x %x\n" % (func, code, header))
    # round keys and H powers for a run against the real GCM datapath, in the
    # layout of the GCM unit model
    if keys:
        sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gcm"))
        import gcm_model
        with open(os.path.join(out_dir, "keys.txt"), "w") as f:
            for k, key in sorted(case.keys.items()):
                fields = [str(k)] + [gcm_model.hex_le(rk) for rk in gcm_model.expand_key(key)]
                fields += [gcm_model.hex_le(power) for power in gcm_model.h_powers(key)]
                f.write(" ".join(fields) + "\n")
    with open(os.path.join(out_dir, "setup.txt"), "w") as f:
        active = sum(1 << s for s in case.active)
        valid = sum(1 << k for k in case.key_valid)
        f.write("%x %x %d %d %d %d %d\n" % (active, valid, discards, *credits))
        f.write("%d\n" % len(case.ctr_start))
        for k, v in sorted(case.ctr_start.items()):
            f.write("%x %x\n" % (k, v))
    return len(beats), len(msgs), len(expect_p), len(expect_np), len(expect_cv), len(expect_sf)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", choices=BUILDS, required=True)
    ap.add_argument("--scenario", choices=SCENARIOS, required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", required=True)
    ap.add_argument("--keys", action="store_true", help="also write keys.txt for the real GCM")
    args = ap.parse_args()
    case = Case(BUILDS[args.build], random.Random(args.seed))
    func, count = SCENARIOS[args.scenario]
    func(case, count)
    counts = write_case(case, args.out, args.keys)
    print("%s %s: %d beats, %d messages, %d posted, %d non-posted, %d completions, "
          "%d stream failures" % ((args.scenario, args.build) + counts))


if __name__ == "__main__":
    main()
