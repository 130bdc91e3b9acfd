# =============================================================================
# spk_tlp.py : TLP builder and receive parser reference model
# =============================================================================
"""TLP construction, header records and the parser's framing rules.

Bytes are kept in wire order. A DW on the bus is the little-endian value of
its four wire bytes, so wire byte 0 of a beat sits in bits [7:0].
"""

import random

# -----------------------------------------------------------------------------
# Build sizes
# -----------------------------------------------------------------------------
BUILDS = {
    "large": dict(DATA_W=512, SEG_N=2, FUNC_N=64, FUNC_W=6, STREAM_N=16, STREAM_W=4,
                  TAG_N=128, TAG_W=7),
    "small": dict(DATA_W=256, SEG_N=1, FUNC_N=16, FUNC_W=4, STREAM_N=4, STREAM_W=2,
                  TAG_N=32, TAG_W=5),
}

SEG_DW = 8
HDR_W = 425
MAX_PAYLOAD_DW = 64

# Header record fields (lsb, width)
FIELDS = {
    "KIND": (0, 4), "H4": (4, 1), "PFX": (5, 1), "BAD": (6, 1), "DATA": (7, 1),
    "LEN": (8, 10), "FBE": (18, 4), "LBE": (22, 4), "TC": (26, 3), "ATTR": (29, 3),
    "EP": (32, 1), "TD": (33, 1), "REQID": (34, 16), "TAG": (50, 8), "ADDR": (58, 64),
    "CPLID": (122, 16), "CPLST": (138, 3), "BCNT": (141, 12), "LADDR": (153, 7),
    "MSGCODE": (160, 8), "CFGREG": (168, 10), "STREAM": (178, 8), "SUB": (186, 2),
    "KSET": (188, 1), "DISC": (189, 1), "CTR": (190, 64), "RAW": (254, 128),
    "PFXRAW": (382, 32), "TOTAL_DW": (414, 11),
}

KIND = dict(MRD=0, MWR=1, CFGRD=2, CFGWR=3, CPL=4, CPLD=5, MSG=6, MSGD=7,
            UNSUP_NP=8, UNSUP_P=9, CPL_LOCK=10)

PREFIX_TYPE = 0x9E

# Fmt and Type
T_MEM, T_MEM_LOCK, T_IO, T_CFG0, T_CFG1 = 0x00, 0x01, 0x02, 0x04, 0x05
T_CPL, T_CPL_LOCK, T_FETCH_ADD, T_SWAP, T_CAS = 0x0A, 0x0B, 0x0C, 0x0D, 0x0E


def pack_record(rec):
    value = 0
    for name, (lsb, width) in FIELDS.items():
        value |= (rec.get(name, 0) & ((1 << width) - 1)) << lsb
    return value


def dw_value(b):
    return b[0] | (b[1] << 8) | (b[2] << 16) | (b[3] << 24)


def be32(value):
    return [(value >> 24) & 0xFF, (value >> 16) & 0xFF, (value >> 8) & 0xFF, value & 0xFF]


# -----------------------------------------------------------------------------
# TLP construction
# -----------------------------------------------------------------------------
def header(fmt, typ, length=0, tc=0, attr=0, td=0, ep=0, dw1=(0, 0, 0, 0),
           dw2=(0, 0, 0, 0), dw3=(0, 0, 0, 0)):
    """Header bytes in wire order. attr bit 2 is IDO, bits 1:0 are RO and NS."""
    byte0 = ((fmt & 7) << 5) | (typ & 0x1F)
    byte1 = ((tc & 7) << 4) | (((attr >> 2) & 1) << 2)
    byte2 = ((td & 1) << 7) | ((ep & 1) << 6) | ((attr & 3) << 4) | ((length >> 8) & 3)
    byte3 = length & 0xFF
    h = [byte0, byte1, byte2, byte3] + list(dw1) + list(dw2)
    if fmt & 1:
        h += list(dw3)
    return h


def mem_request(write, addr, length, reqid, tag, fbe=0xF, lbe=0xF, tc=0, attr=0, lock=False,
                force4=False, payload=None, td=0):
    four = force4 or addr >= (1 << 32)
    fmt = (2 if write else 0) | (1 if four else 0)
    typ = T_MEM_LOCK if lock else T_MEM
    if length == 1:
        lbe = 0
    dw1 = (reqid >> 8, reqid & 0xFF, tag & 0xFF, ((lbe & 0xF) << 4) | (fbe & 0xF))
    if four:
        dw2, dw3 = be32(addr >> 32), be32(addr & 0xFFFFFFFC)
    else:
        dw2, dw3 = be32(addr & 0xFFFFFFFC), (0, 0, 0, 0)
    h = header(fmt, typ, length & 0x3FF, tc, attr, td, 0, dw1, dw2, dw3)
    if write:
        n = length if length else 1024
        h += payload if payload is not None else [random.randrange(256) for _ in range(4 * n)]
    return h


def cfg_request(write, target_id, reg, reqid, tag, fbe=0xF, data=0, type1=False, length=1):
    fmt = 2 if write else 0
    dw1 = (reqid >> 8, reqid & 0xFF, tag & 0xFF, fbe & 0xF)
    dw2 = (target_id >> 8, target_id & 0xFF, (reg >> 6) & 0xF, (reg & 0x3F) << 2)
    h = header(fmt, T_CFG1 if type1 else T_CFG0, length, 0, 0, 0, 0, dw1, dw2)
    if write:
        for _ in range(length if length else 1024):
            h += [data & 0xFF, (data >> 8) & 0xFF, (data >> 16) & 0xFF, (data >> 24) & 0xFF]
    return h


def completion(cplid, reqid, tag, status=0, bcnt=4, laddr=0, length=0, data=True, lock=False,
               tc=0, attr=0, payload=None):
    fmt = 2 if data else 0
    typ = T_CPL_LOCK if lock else T_CPL
    dw1 = (cplid >> 8, cplid & 0xFF, ((status & 7) << 5) | ((bcnt >> 8) & 0xF), bcnt & 0xFF)
    dw2 = (reqid >> 8, reqid & 0xFF, tag & 0xFF, laddr & 0x7F)
    h = header(fmt, typ, length & 0x3FF, tc, attr, 0, 0, dw1, dw2)
    if data:
        n = length if length else 1024
        h += payload if payload is not None else [random.randrange(256) for _ in range(4 * n)]
    return h


def message(route, code, reqid, length=0, data=False):
    fmt = 3 if data else 1
    dw1 = (reqid >> 8, reqid & 0xFF, 0, code & 0xFF)
    h = header(fmt, 0x10 | (route & 7), length & 0x3FF, 0, 0, 0, 0, dw1, (0, 0, 0, 0),
               (0, 0, 0, 0))
    if data:
        n = length if length else 1024
        h += [random.randrange(256) for _ in range(4 * n)]
    return h


def raw_tlp(fmt, typ, length, nbytes_after_header=0, h4=None):
    """Arbitrary format and type, for illegal combinations."""
    four = (fmt & 1) if h4 is None else h4
    dw = [tuple(random.randrange(256) for _ in range(4)) for _ in range(3)]
    h = header(fmt, typ, length, 0, 0, 0, 0, dw[0], dw[1], dw[2])
    if four and not (fmt & 1):
        h += list(dw[2])
    h += [random.randrange(256) for _ in range(nbytes_after_header)]
    return h


def with_prefix(tlp, stream, sub, kset=0, discard=0, counter=0, ptype=PREFIX_TYPE, reserved=0):
    """Prefix, header and payload as given, then a 4 DW tag."""
    pfx = [ptype & 0xFF, stream & 0xFF,
           ((sub & 3) << 6) | ((kset & 1) << 5) | ((discard & 1) << 4) | ((reserved >> 8) & 0xF),
           reserved & 0xFF]
    ctr = [(counter >> (8 * (7 - i))) & 0xFF for i in range(8)]
    tag = [random.randrange(256) for _ in range(16)]
    return pfx + ctr + tlp + tag


# -----------------------------------------------------------------------------
# Header record, from the receive parser rules
# -----------------------------------------------------------------------------
def decode(tlp):
    """Record fields and expected size of a TLP from its first 7 DW."""
    b = list(tlp[:28]) + [0] * max(0, 28 - len(tlp))
    pfx = (b[0] >> 5) == 0b100
    h = b[12:28] if pfx else b[0:16]
    fmt, typ = h[0] >> 5, h[0] & 0x1F
    length = ((h[2] & 3) << 8) | h[3]
    length_dw = length if length else 1024
    has_data, h4 = (fmt >> 1) & 1, fmt & 1
    td = h[2] >> 7
    is_cpl = (typ >> 1) == 0b0101

    # Kind and legality
    legal, kind = True, KIND["UNSUP_P"]
    if typ == T_MEM and fmt in (0, 1):
        kind = KIND["MRD"]
    elif typ == T_MEM and fmt in (2, 3):
        kind = KIND["MWR"]
    elif typ == T_MEM_LOCK and fmt in (0, 1):
        kind = KIND["UNSUP_NP"]
    elif typ in (T_IO, T_CFG1) and fmt in (0, 2):
        kind = KIND["UNSUP_NP"]
    elif typ == T_CFG0 and fmt == 0:
        kind = KIND["CFGRD"]
    elif typ == T_CFG0 and fmt == 2:
        kind = KIND["CFGWR"]
    elif typ == T_CPL and fmt == 0:
        kind = KIND["CPL"]
    elif typ == T_CPL and fmt == 2:
        kind = KIND["CPLD"]
    elif typ == T_CPL_LOCK and fmt in (0, 2):
        kind = KIND["CPL_LOCK"]
    elif typ in (T_FETCH_ADD, T_SWAP, T_CAS) and fmt in (2, 3):
        kind = KIND["UNSUP_NP"]
    elif (typ >> 3) == 0b10 and fmt == 1:
        kind, legal = KIND["MSG"], (typ & 7) < 6
    elif (typ >> 3) == 0b10 and fmt == 3:
        kind, legal = KIND["MSGD"], (typ & 7) < 6
    else:
        legal = False

    dw2 = (h[8] << 24) | (h[9] << 16) | (h[10] << 8) | h[11]
    dw3 = (h[12] << 24) | (h[13] << 16) | (h[14] << 8) | h[15]
    addr = ((dw2 << 32) | (dw3 & ~3)) if h4 else (dw2 & ~3)

    # Checks
    pfx_bad = pfx and (b[0] != PREFIX_TYPE or (b[2] & 0xF) != 0 or b[3] != 0)
    # sub-stream of the type: posted 0 (memory writes and messages),
    # completions 2, other requests 1; type 0 configuration requests are free
    if typ in (T_CPL, T_CPL_LOCK):
        type_sub = 2
    elif (typ == T_MEM and fmt & 2) or (typ >> 3) == 0b10:
        type_sub = 0
    else:
        type_sub = 1
    sub = b[2] >> 6
    if pfx and (sub == 3 or (typ != T_CFG0 and sub != type_sub)):
        pfx_bad = True
    mem = typ in (T_MEM, T_MEM_LOCK) and fmt < 4
    crosses = mem and ((addr >> 2) & 0x3FF) + length_dw > 1024
    over_mps = has_data and length_dw > MAX_PAYLOAD_DW
    single = typ in (T_CFG0, T_CFG1, T_IO) and length != 1
    bad = (not legal) or pfx_bad or td or over_mps or crosses or single

    total = (7 if pfx else 0) + (4 if h4 else 3) + (length_dw if has_data else 0)
    rec = dict(
        KIND=kind, H4=h4, PFX=int(pfx), BAD=int(bad), DATA=has_data, LEN=length,
        FBE=h[7] & 0xF, LBE=h[7] >> 4, TC=(h[1] >> 4) & 7,
        ATTR=(((h[1] >> 2) & 1) << 2) | ((h[2] >> 4) & 3), EP=(h[2] >> 6) & 1, TD=td,
        REQID=((h[8] << 8) | h[9]) if is_cpl else ((h[4] << 8) | h[5]),
        TAG=h[10] if is_cpl else h[6], ADDR=addr,
        CPLID=((h[4] << 8) | h[5]) if is_cpl else ((h[8] << 8) | h[9]),
        CPLST=h[6] >> 5, BCNT=((h[6] & 0xF) << 8) | h[7], LADDR=h[11] & 0x7F, MSGCODE=h[7],
        CFGREG=((h[10] & 0xF) << 6) | (h[11] >> 2),
        STREAM=b[1] if pfx else 0, SUB=(b[2] >> 6) if pfx else 0,
        KSET=((b[2] >> 5) & 1) if pfx else 0, DISC=((b[2] >> 4) & 1) if pfx else 0,
        CTR=int.from_bytes(bytes(b[4:12]), "big") if pfx else 0,
        RAW=int.from_bytes(bytes(h), "little"), PFXRAW=dw_value(b[0:4]) if pfx else 0,
        TOTAL_DW=total,
    )
    return rec


# -----------------------------------------------------------------------------
# Packing into beats and the parser's view of them
# -----------------------------------------------------------------------------
def checksum(dws):
    value = 0
    for dw in dws:
        value = (((value << 1) | (value >> 31)) & 0xFFFFFFFF) ^ dw
    return value


def pad_dw(tlp):
    tlp = list(tlp)
    while len(tlp) % 4:
        tlp.append(0)
    return [dw_value(tlp[i:i + 4]) for i in range(0, len(tlp), 4)]


def pack(tlps, seg_n, rng, gap_prob=0.15, align=(), tight=()):
    """Place TLPs (lists of DW values) at segment starts. A TLP in align starts
    a beat, one in tight follows its predecessor with no gap. Returns input
    beats, the first and last DW position of each TLP and the DW stream."""
    beat_dw = SEG_DW * seg_n
    stream = []  # one entry per DW: (value, tlp index or None)
    places = []
    for index, dws in enumerate(tlps):
        if index in align:
            while len(stream) % beat_dw:
                stream.append((rng.getrandbits(32), None))
        while index not in align and index not in tight and rng.random() < gap_prob:
            stream += [(rng.getrandbits(32), None)] * SEG_DW
        start = len(stream)
        stream += [(dw, index) for dw in dws]
        while len(stream) % SEG_DW:
            stream.append((rng.getrandbits(32), None))
        places.append((start, start + len(dws) - 1))
    while len(stream) % beat_dw:
        stream.append((rng.getrandbits(32), None))
    starts, ends = {}, {}
    for start, last in places:
        starts[start] = True
        ends[last] = True
    beats = []
    for first in range(0, len(stream), beat_dw):
        data, sop, eop, ptr = 0, 0, 0, 0
        for k in range(beat_dw):
            data |= stream[first + k][0] << (32 * k)
            if first + k in starts:
                sop |= 1 << (k // SEG_DW)
            if first + k in ends:
                eop |= 1 << (k // SEG_DW)
                ptr |= (k % SEG_DW) << (3 * (k // SEG_DW))
        beats.append(dict(data=data, sop=sop, eop=eop, ptr=ptr))
    return beats, places, stream


def parse(tlps_bytes, seg_n, rng, gap_prob=0.15, align=(), tight=(), spurious=0.0):
    """Input beats, expected parser output beats and expected error events.
    With spurious > 0 some beats carry a sop inside a TLP, which makes that
    TLP malformed, or an eop in an idle segment, which is ignored."""
    dw_lists = [pad_dw(t) for t in tlps_bytes]
    beats, places, stream = pack(dw_lists, seg_n, rng, gap_prob, align, tight)
    beat_dw = SEG_DW * seg_n
    extra_sop = {}
    for index, (start, last) in enumerate(places):
        inner = list(range(start // SEG_DW + 1, last // SEG_DW + 1))
        if inner and rng.random() < spurious:
            seg = rng.choice(inner)
            extra_sop[index] = seg * SEG_DW
            beat = beats[seg // seg_n]
            beat["sop"] |= 1 << (seg % seg_n)
    for seg in range(len(stream) // SEG_DW):
        idle = all(owner is None for _, owner in stream[seg * SEG_DW:(seg + 1) * SEG_DW])
        if idle and rng.random() < spurious:
            beats[seg // seg_n]["eop"] |= 1 << (seg % seg_n)
            beats[seg // seg_n]["ptr"] |= rng.randrange(8) << (3 * (seg % seg_n))
    recs = []
    for index in range(len(tlps_bytes)):
        # The record is read from the segment as framed, fill included
        window = []
        for value, _ in stream[places[index][0]:places[index][0] + 7]:
            window += [(value >> (8 * i)) & 0xFF for i in range(4)]
        rec = decode(window)
        framed = len(dw_lists[index])
        start, last = places[index]
        start_off = start % beat_dw
        room = beat_dw - start_off
        mismatch = framed != rec["TOTAL_DW"]
        early = mismatch and (framed <= room or rec["TOTAL_DW"] <= room)
        inner_sop = index in extra_sop
        early = early or (inner_sop and extra_sop[index] // beat_dw == start // beat_dw)
        eop_bad = rec["BAD"] or mismatch or inner_sop
        rec["BAD"] = int(rec["BAD"] or early)
        recs.append(dict(rec=rec, eop_bad=int(eop_bad), start=start, last=last,
                         dws=dw_lists[index]))
    by_start, by_end = {}, {}
    for entry in recs:
        by_start.setdefault(entry["start"] // beat_dw, []).append(entry)
        by_end.setdefault(entry["last"] // beat_dw, []).append(entry)
    out = []
    events = []
    open_last = -1
    for number, beat in enumerate(beats):
        first = number * beat_dw
        hdr, bad, sop, eop, ptr = 0, 0, 0, 0, 0
        for entry in by_start.get(number, []):
            s = (entry["start"] - first) // SEG_DW
            hdr |= pack_record(entry["rec"]) << (HDR_W * s)
            sop |= 1 << s
        event = None
        for entry in sorted(by_end.get(number, []), key=lambda item: item["last"]):
            s = (entry["last"] - first) // SEG_DW
            eop |= 1 << s
            ptr |= ((entry["last"] - first) % SEG_DW) << (3 * s)
            if entry["eop_bad"]:
                bad |= 1 << s
                if event is None:
                    event = entry["rec"]["RAW"]
        if event is not None:
            events.append(event)
        if sop or open_last >= first:
            out.append(dict(data=beat["data"], sop=sop, eop=eop, ptr=ptr, hdr=hdr, bad=bad))
        for entry in by_start.get(number, []):
            open_last = max(open_last, entry["last"])
    return beats, out, events, recs
