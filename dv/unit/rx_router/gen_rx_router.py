#!/usr/bin/env python3
# =============================================================================
# gen_rx_router.py : stimulus and expected routing for the router test
# =============================================================================
"""Writes the link beats, the environment settings and the expected routing
of every TLP. The expected values follow the receive disposition rules and
the write filter and tag table rules of the testbench models."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "rx_parser"))
import spk_tlp as tlp  # noqa: E402

UNLOCKED, LOCKED, RUN, ERROR = 0, 1, 2, 3
DELIVER, UR, CA, DROP = 0, 1, 2, 3
EVT_UR, EVT_UNX_CPL, EVT_MALF, EVT_POISON, EVT_RX_UR, EVT_RX_CA = 1, 3, 4, 5, 9, 10
POSTED, NONPOSTED, CPL, CFG = 0, 1, 2, 3
WF_ALLOW, WF_IGNORE, WF_ERROR = 0, 1, 2

CFG_BUS = 0x3A
PF_BAR0 = 0xC000_0000
VF_BAR0 = 0x12_0000_0000
REG_BAR0 = 4
REG_ROM = 12
REG_SRIOV = 66
SLOT_BYTES = 512


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, build, rng):
        self.b = build
        n = build["FUNC_N"]
        self.n = n
        self.num_vfs = n - 3
        self.vf_en = 1
        self.vf_mse = 1
        self.mem_en = [0 if rng.random() < 0.08 else 1 for _ in range(n)]
        self.mem_en[0] = 1
        self.mps = [rng.choice([0, 1]) for _ in range(n)]
        self.state = [rng.choice([UNLOCKED] * 4 + [LOCKED] * 2 + [RUN] * 3 + [ERROR])
                      for _ in range(n)]
        self.bound = [int(s != UNLOCKED or rng.random() < 0.1) for s in self.state]
        self.stream = [rng.randrange(build["STREAM_N"]) for _ in range(n)]
        self.fence = [int(s == ERROR or rng.random() < 0.05) for s in self.state]
        # Directed cases use these functions
        self.run_vf = 3
        self.state[self.run_vf], self.bound[self.run_vf], self.fence[self.run_vf] = RUN, 1, 0
        self.stream[self.run_vf] = 2 % build["STREAM_N"]
        self.run_vf2 = 5
        self.state[self.run_vf2], self.bound[self.run_vf2], self.fence[self.run_vf2] = RUN, 1, 0
        self.run_vf3 = 4
        self.state[self.run_vf3], self.bound[self.run_vf3], self.fence[self.run_vf3] = RUN, 1, 0
        self.mem_en[self.run_vf] = self.mem_en[self.run_vf2] = self.mem_en[self.run_vf3] = 1
        self.clear_fn = 1
        self.state[1], self.fence[1], self.mem_en[1] = UNLOCKED, 0, 1
        self.state[0], self.fence[0] = UNLOCKED, 0
        self.fence_fn = 2
        self.state[2], self.bound[2], self.fence[2] = ERROR, 1, 1
        self.initial = dict(state=list(self.state), bound=list(self.bound),
                            stream=list(self.stream), fence=list(self.fence))
        # Tag table of the DMA model
        self.rows_per_slot = SLOT_BYTES * 8 // build["DATA_W"]
        self.row_bytes = build["DATA_W"] // 8
        self.tags = []
        for _ in range(build["TAG_N"]):
            func = rng.randrange(n)
            locked = self.state[func] in (LOCKED, RUN)
            prot = (1, self.stream[func]) if locked else (0, 0)
            if rng.random() < 0.1:
                prot = (1 - prot[0], rng.randrange(build["STREAM_N"]))
            self.tags.append(dict(live=int(rng.random() < 0.8), func=func, pv=prot[0],
                                  ps=prot[1], claimed=0))
        self.tags[0].update(live=1, func=self.clear_fn, pv=0, ps=0)
        self.tags[1].update(live=1, func=self.fence_fn, pv=1, ps=self.stream[self.fence_fn])
        self.tags[2].update(live=1, func=self.run_vf3, pv=1, ps=self.stream[self.run_vf3])
        self.tags[3].update(live=1, func=self.run_vf2, pv=1, ps=self.stream[self.run_vf2])
        # Locked functions that take a locked-field write with a completion
        # behind it, each with a tag of its own
        special = (0, self.clear_fn, self.fence_fn, self.run_vf, self.run_vf2, self.run_vf3)
        self.window_fns = [fn for fn in range(n) if fn not in special and self.exists(fn)
                           and self.state[fn] in (LOCKED, RUN) and not self.fence[fn]][:4]
        for tag, fn in enumerate(self.window_fns, 4):
            self.tags[tag].update(live=1, func=fn, pv=1, ps=self.stream[fn])
        self.fence_lookups = 0
        self.quiet_lookups = 0
        self.initial_tags = [dict(t) for t in self.tags]

    def exists(self, fn):
        return fn < self.n and (fn == 0 or (self.vf_en and fn <= self.num_vfs))

    def locked(self, fn):
        return self.state[fn] in (LOCKED, RUN)

    # Write filter of the testbench cfg model
    def write_filter(self, fn, reg, be):
        held = self.state[fn] in (LOCKED, RUN, ERROR)
        vfs_held = any(self.state[v] in (LOCKED, RUN, ERROR) for v in range(1, self.n))
        if fn == 0 and reg == REG_SRIOV and vfs_held:
            return WF_ERROR, 1
        if reg == REG_BAR0 and held and be != 0:
            return WF_ERROR, 0
        if reg == REG_ROM and held:
            return WF_IGNORE, 0
        return WF_ALLOW, 0

    # Interface state model: a locked-field write sends locked functions to ERROR
    def error_event(self, fn, vfs):
        targets = [fn] + (list(range(1, self.n)) if vfs else [])
        for f in targets:
            if self.state[f] in (LOCKED, RUN):
                self.state[f] = ERROR
                self.fence[f] = 1

    # Tag table model. A fenced function's tags count as orphaned, so its
    # lookups claim nothing.
    def lookup(self, tag, fn, pv, ps, bcnt, length_dw, status, poisoned):
        t = self.tags[tag]
        offset = SLOT_BYTES - bcnt
        first = offset // self.row_bytes
        rows = (length_dw * 4 + self.row_bytes - 1) // self.row_bytes
        mask = ((1 << rows) - 1) << first
        match = t["live"] and t["func"] == fn and t["pv"] == pv and (not pv or t["ps"] == ps)
        if match and self.fence[fn]:
            self.quiet_lookups += 1
            return False, True, None
        hit = (match and status == 0 and not poisoned and 0 < bcnt <= SLOT_BYTES and rows > 0
               and first + rows <= self.rows_per_slot and not (t["claimed"] & mask))
        if hit:
            t["claimed"] |= mask
        return hit, match, tag * self.rows_per_slot + first


# -----------------------------------------------------------------------------
# Error completion header, wire order
# -----------------------------------------------------------------------------
def first_skip(be):
    for i in range(4):
        if be & (1 << i):
            return i
    return 0


def top_enable(be):
    for i in (3, 2, 1):
        if be & (1 << i):
            return i
    return 0


def ur_completion(rec, completer_id):
    raw = rec["RAW"].to_bytes(16, "little")
    typ = raw[0] & 0x1F
    length = rec["LEN"] or 1024
    fbe, lbe = rec["FBE"], rec["LBE"]
    if typ in (tlp.T_MEM, tlp.T_MEM_LOCK):
        if length == 1:
            count = 1 if fbe == 0 else top_enable(fbe) - first_skip(fbe) + 1
        else:
            count = length * 4 - first_skip(fbe) - (3 - top_enable(lbe))
        lower = (rec["ADDR"] & 0x7C) | first_skip(fbe)
    else:
        count, lower = 4, 0
    attr = rec["ATTR"]
    b = [0x0A,
         (rec["TC"] << 4) | (((attr >> 2) & 1) << 2), (attr & 3) << 4, 0,
         completer_id >> 8, completer_id & 0xFF, (1 << 5) | ((count >> 8) & 0xF), count & 0xFF,
         rec["REQID"] >> 8, rec["REQID"] & 0xFF, rec["TAG"], lower & 0x7F, 0, 0, 0, 0]
    return int.from_bytes(bytes(b), "little")


def log_order(raw):
    """Header as the AER header log holds it: byte 0 in bits [31:24] of DW 0,
    and DW 3 zero for a 3 DW header."""
    data = raw.to_bytes(16, "little")
    words = [int.from_bytes(data[4 * n:4 * n + 4], "big") for n in range(4)]
    if not (data[0] >> 5) & 1:
        words[3] = 0
    return sum(word << (32 * n) for n, word in enumerate(words))


# -----------------------------------------------------------------------------
# Receive disposition
# -----------------------------------------------------------------------------
def bar_function(env, addr):
    """Function by PF BAR0, then VF BAR0, the PF when neither, and whether
    the address hits with memory space enabled."""
    pf_hit = (addr >> 20) == (PF_BAR0 >> 20)
    offset = (addr >> 16) - (VF_BAR0 >> 16)
    index = offset if 0 <= offset < 256 else None
    vf_hit = (index is not None and index < env.num_vfs and index + 1 < env.n
              and env.vf_en and env.vf_mse)
    fn = 0 if (pf_hit or not vf_hit) else index + 1
    return fn, (pf_hit or vf_hit) and env.mem_en[fn]


def route(env, entry, out):
    rec, eop_bad = entry["rec"], entry["eop_bad"]
    b = env.b
    kind, bad, pfx, stream = rec["KIND"], rec["BAD"], rec["PFX"], rec["STREAM"]
    poisoned = rec["EP"]
    length_dw = rec["LEN"] or 1024
    disp, dest, func, row, completer = DROP, POSTED, 0, None, CFG_BUS << 8
    raw_type = rec["RAW"] & 0x1F
    K = tlp.KIND
    # error event: None, or the code; a poisoned stream TLP is left to the
    # receive stream engine, and so are the poison bit and status of a stream
    # completion that matches its tag (report)
    event = None
    report = 0 if kind in (K["CPL"], K["CPLD"]) else 1

    if kind in (K["MRD"], K["MWR"]):
        fn, hit = bar_function(env, rec["ADDR"])
        st = env.state[fn]
        on_stream = pfx and env.bound[fn] and stream == env.stream[fn]
        allowed = not env.fence[fn] and ((st == UNLOCKED and not pfx) or (st == RUN and on_stream))
        ok = hit and allowed
        func = fn
        if kind == K["MRD"]:
            dest, completer = NONPOSTED, (CFG_BUS << 8) | fn
            disp = DELIVER if ok and not poisoned else UR
            if poisoned:
                event = None if pfx else EVT_POISON
            elif not ok:
                event = EVT_UR
        else:
            over = length_dw > (32 if env.mps[fn] == 0 else 64)
            disp = DELIVER if ok and not over and not poisoned else DROP
            if poisoned:
                event = None if pfx else EVT_POISON
            elif not ok:
                event = EVT_UR
            elif over:
                event = EVT_MALF
    elif kind in (K["CFGRD"], K["CFGWR"]):
        dest = NONPOSTED
        target = rec["CPLID"]
        fn = target & 0xFF
        func = fn if fn < env.n else 0
        completer = target
        if not bad and not pfx and not poisoned and env.exists(fn):
            data = entry["dws"][3] if len(entry["dws"]) > 3 else 0
            decision, vfs = WF_ALLOW, 0
            if kind == K["CFGWR"]:
                decision, vfs = env.write_filter(fn, rec["CFGREG"], rec["FBE"])
                if decision == WF_ERROR or vfs:
                    out["err"].append((fn, vfs))
                    env.error_event(fn, vfs)
            out["cfg"].append((int(kind == K["CFGWR"]), fn, rec["CFGREG"], rec["FBE"], data,
                               rec["REQID"], rec["TAG"], rec["ATTR"], rec["TC"], decision,
                               target >> 8))
            return
        disp = UR
        event = EVT_POISON if poisoned and not pfx else EVT_UR
    elif kind in (K["CPL"], K["CPLD"]):
        dest = CPL
        reqid = rec["REQID"]
        fn = reqid & 0xFF
        func = fn if fn < env.n else 0
        ok = not bad and (reqid >> 8) == CFG_BUS and fn < env.n and rec["TAG"] < b["TAG_N"]
        quiet = fn < env.n and (env.fence[fn] or env.state[fn] == ERROR)
        hit = match = False
        status = rec["CPLST"]
        if ok and fn == env.fence_fn:
            env.fence_lookups += 1
        if ok:
            hit, match, row = env.lookup(rec["TAG"], fn, pfx, stream % b["STREAM_N"], rec["BCNT"],
                                         length_dw if rec["DATA"] else 0, status, poisoned)
            disp = DELIVER if hit else DROP
            if not hit:
                row = None
        # A matched completion that fails its read is logged by its poison bit
        # or status, a stream one by the receive stream engine. CRS is an
        # unexpected completion and reserved status values count as UR.
        if quiet or hit:
            event = None
        elif match and (poisoned or status != 0):
            report = 1
            if not pfx:
                event = (EVT_POISON if poisoned else EVT_UNX_CPL if status == 2 else
                         EVT_RX_CA if status == 4 else EVT_RX_UR)
        else:
            event = EVT_UNX_CPL
    elif kind == K["UNSUP_NP"]:
        dest = NONPOSTED
        disp = UR
        if raw_type == tlp.T_CFG1:
            completer = rec["CPLID"]
        elif raw_type in (tlp.T_MEM_LOCK, tlp.T_FETCH_ADD, tlp.T_SWAP, tlp.T_CAS):
            func = bar_function(env, rec["ADDR"])[0]
            completer = (CFG_BUS << 8) | func
        if not (poisoned and pfx):
            event = EVT_POISON if poisoned else EVT_UR
    elif kind == K["CPL_LOCK"]:
        dest = CPL
        fn = rec["REQID"] & 0xFF
        func = fn if fn < env.n else 0
        quiet = fn < env.n and (env.fence[fn] or env.state[fn] == ERROR)
        event = None if quiet else EVT_UNX_CPL
        report = 0
    elif kind == K["UNSUP_P"]:
        event = EVT_UR
    elif kind in (K["MSG"], K["MSGD"]):
        event = None if rec["MSGCODE"] == 0x7F else EVT_UR
    if bad:
        disp = DROP
        event = None
    if event is not None and not eop_bad:
        out["evt"].append((func, event, log_order(rec["RAW"])))
    out["rtr"].append((tlp.pack_record(rec), disp, dest, func, row if disp == DELIVER else None,
                       eop_bad, tlp.checksum(entry["dws"]), report))
    if disp == UR and not eop_bad:
        out["cpl"].append((func, ur_completion(rec, completer)))


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def bar_address(env, rng, fn=None):
    if fn is None:
        pick = rng.random()
        if pick < 0.35:
            fn = 0
        elif pick < 0.9:
            fn = rng.randrange(1, env.n + 3)
        else:
            return rng.choice([0x1000_0000, 0xC010_0000, VF_BAR0 - 0x10000]) + \
                (rng.getrandbits(10) << 2)
    if fn == 0:
        base, span = PF_BAR0, 1 << 20
        if rng.random() < 0.1:
            return base + rng.choice([0xF0000, 0xF0100, 0xF8000, 0xF8004])
    else:
        base, span = VF_BAR0 + (fn - 1) * 0x10000, 1 << 16
        if rng.random() < 0.1:
            return base + rng.choice([0xE000, 0xE040, 0xF000, 0xF004])
    return base + (rng.randrange(span // 4096) << 12) + (rng.getrandbits(8) << 2)


def stream_of(env, rng, fn):
    """Prefix choice: none, the function's own stream, or another."""
    if rng.random() < 0.5:
        return None
    if fn < env.n and rng.random() < 0.7:
        return env.stream[fn]
    return rng.randrange(env.b["STREAM_N"] + 1)


def protect(t, stream, rng, sub):
    if stream is None:
        return t
    return tlp.with_prefix(t, stream, sub, rng.getrandbits(1), 0, rng.getrandbits(64))


def poison(t, rng, rate=0.04):
    """Sets EP in a TLP's header bytes now and then."""
    if rng.random() < rate:
        t = list(t)
        t[2] |= 0x40
    return t


def random_tlp(env, rng):
    reqid = rng.getrandbits(16)
    tag = rng.getrandbits(8)
    pick = rng.random()
    if pick < 0.55:
        fn = 0 if rng.random() < 0.3 else rng.randrange(1, env.n + 3)
        addr = bar_address(env, rng, fn if rng.random() < 0.95 else None)
        write = rng.random() < 0.5
        length = rng.choice([1, 2, 4, 8, 16, 32, 33, 64]) if write else rng.choice([1, 2, 16, 128])
        if (addr & 0xFFF) + 4 * length > 4096:
            addr &= ~0xFFF
        t = tlp.mem_request(write, addr, length, reqid, tag, fbe=rng.choice([0xF, 0x1, 0x6, 0x8]),
                            lbe=rng.choice([0xF, 0x1, 0x7]), tc=rng.randrange(8),
                            attr=rng.randrange(8), force4=rng.random() < 0.2)
        t = protect(poison(t, rng), stream_of(env, rng, fn), rng, 0 if write else 1)
    elif pick < 0.65:
        fn = rng.randrange(env.n + 2)
        write = rng.random() < 0.6
        reg = rng.choice([0, 1, 3, 15, REG_ROM, REG_BAR0 if rng.random() < 0.3 else 16,
                          REG_SRIOV if rng.random() < 0.02 else 17, rng.getrandbits(10)])
        t = tlp.cfg_request(write, (rng.getrandbits(8) << 8) | fn, reg, reqid, tag,
                            rng.getrandbits(4), rng.getrandbits(32), type1=rng.random() < 0.05)
        t = poison(t, rng)
        if rng.random() < 0.05:
            t = protect(t, 0, rng, 1)
    elif pick < 0.88:
        number = rng.randrange(env.b["TAG_N"] + 2)
        entry = env.tags[number % env.b["TAG_N"]]
        fn = entry["func"] if rng.random() < 0.85 else rng.randrange(env.n + 1)
        bus = CFG_BUS if rng.random() < 0.95 else CFG_BUS + 1
        bcnt = SLOT_BYTES - 64 * rng.randrange(8)
        status = 0 if rng.random() < 0.92 else rng.choice([1, 4, 1, 4, 2, 3, 5, 6, 7])
        length = rng.choice([16, 16, 16, 8, 1]) if status == 0 else 0
        t = tlp.completion(rng.getrandbits(16), (bus << 8) | fn, number, status, bcnt,
                           rng.getrandbits(7), length, data=length > 0)
        t = poison(t, rng)
        if entry["pv"] and rng.random() < 0.85:
            t = protect(t, entry["ps"], rng, 2)
        elif rng.random() < 0.1:
            t = protect(t, rng.randrange(env.b["STREAM_N"]), rng, 2)
    elif pick < 0.93:
        data = rng.random() < 0.5
        code = 0x7F if rng.random() < 0.3 else rng.getrandbits(8)
        t = tlp.message(rng.choice([0, 2, 3, 4]), code, reqid, 1 if data else 0, data)
    elif pick < 0.97:
        choice = rng.choice(["io", "fetch", "cas", "lock", "cpl_lock", "cfg1", "bar", "bar"])
        if choice == "io":
            t = tlp.header(0, tlp.T_IO, 1, dw1=(0, 0, tag, 0xF), dw2=(0, 0, 0x10, 0))
        elif choice == "fetch":
            t = tlp.header(2, tlp.T_FETCH_ADD, 2, dw1=(1, 2, tag, 0xF),
                           dw2=(0, 0, 0, 0x40)) + [2] * 8
        elif choice == "cas":
            t = tlp.header(3, tlp.T_CAS, 4, dw1=(1, 2, tag, 0xF), dw2=(0, 0, 0, 0),
                           dw3=(0xC0, 0, 0x10, 0)) + [3] * 16
        elif choice == "lock":
            t = tlp.mem_request(False, PF_BAR0 + 0x40, 2, reqid, tag, lock=True)
        elif choice == "bar" and rng.random() < 0.5:
            t = tlp.mem_request(False, bar_address(env, rng), 1, reqid, tag, lock=True)
        elif choice == "bar":
            addr = bar_address(env, rng) & ~7
            four = addr >= (1 << 32)
            dw2, dw3 = ((tlp.be32(addr >> 32), tlp.be32(addr & 0xFFFFFFFC)) if four
                        else (tlp.be32(addr), (0, 0, 0, 0)))
            t = tlp.header(2 | int(four), tlp.T_SWAP, 2, dw1=(1, 2, tag, 0xF), dw2=dw2,
                           dw3=dw3) + [4] * 8
        elif choice == "cpl_lock":
            fn = rng.randrange(env.n + 2)
            t = tlp.completion(0x0100, (CFG_BUS << 8) | fn, 1, 0, 8, 0, 2, lock=True)
            t = protect(t, stream_of(env, rng, fn), rng, 2)
        else:
            t = tlp.cfg_request(False, (CFG_BUS << 8) | 2, 0, reqid, tag, type1=True)
    else:
        choice = rng.choice(["length", "cross4k", "prefix"])
        if choice == "length":
            t = tlp.mem_request(rng.random() < 0.5, PF_BAR0 + 0x100, 4, reqid, tag)
            t = tlp.with_prefix(t, env.stream[0], 1) if rng.random() < 0.5 else t
            t = t + [0] * 4 * rng.choice([1, 5, 13])
        elif choice == "cross4k":
            t = tlp.mem_request(rng.random() < 0.5, PF_BAR0 + 0xFF0, 8, reqid, tag)
        else:
            t = tlp.with_prefix(tlp.mem_request(False, PF_BAR0, 1, reqid, tag), 1, 1, ptype=0x9C)
    return t


def directed(env, rng):
    """Cases that need a fixed arrangement. Returns TLPs, the ones that start a
    beat, and the ones placed right after their predecessor."""
    b = env.b
    f, s = env.run_vf, env.stream[env.run_vf]
    vf_base = VF_BAR0 + (f - 1) * 0x10000
    cases, align, tight = [], set(), set()

    def add(t, start=False, follow=False):
        if start:
            align.add(len(cases))
        if follow:
            tight.add(len(cases))
        cases.append(t)

    # Locked-field write and a stream write to the same function in one beat
    add(tlp.cfg_request(True, (CFG_BUS << 8) | f, REG_BAR0, 0x0001, 1, 0xF, 0xDEAD0000), True)
    add(tlp.with_prefix(tlp.mem_request(True, vf_base + 0x100, 2, 0x0001, 2), s, 0), False, True)
    add(tlp.with_prefix(tlp.mem_request(False, vf_base + 0x200, 1, 0x0001, 3), s, 1), True)

    # A completion to rows already claimed, two completions in one beat
    tag = 0
    reqid = (CFG_BUS << 8) | env.clear_fn
    add(tlp.completion(0x0100, reqid, tag, 0, 512, 0, 16), True)
    add(tlp.completion(0x0100, reqid, tag, 0, 512, 0, 16), True)
    add(tlp.completion(0x0100, reqid, tag, 0, 64, 0, 1), True)
    add(tlp.completion(0x0100, reqid, tag, 0, 128, 0, 1), False, True)

    # Fenced function: a matching completion and a clear one, both dropped
    # unlogged, then an error status on a tag its requester does not own
    fenced = (CFG_BUS << 8) | env.fence_fn
    add(tlp.with_prefix(tlp.completion(0x0100, fenced, 1, 0, 512, 0, 16),
                        env.stream[env.fence_fn], 2), True)
    add(tlp.completion(0x0100, fenced, 0, 1, 4, 0, 0, data=False), True)
    add(tlp.completion(0x0100, CFG_BUS << 8, 0, 1, 4, 0, 0, data=False), True)
    add(tlp.completion(0x0100, CFG_BUS << 8, 0, 4, 4, 0, 0, data=False), True)

    # A locked-field write with a completion of the same function behind it
    # in its beat and in the next. Both see the fence, so their lookups count
    # their bytes without claiming rows.
    f3, s3 = env.run_vf3, env.stream[env.run_vf3]
    reqid3 = (CFG_BUS << 8) | f3
    add(tlp.cfg_request(True, reqid3, REG_BAR0, 0x0001, 14, 0xF, 0xBEEF0000), True)
    add(tlp.with_prefix(tlp.completion(0x0100, reqid3, 2, 0, 512, 0, 1), s3, 2), False, True)
    add(tlp.with_prefix(tlp.completion(0x0100, reqid3, 2, 0, 508, 4, 1), s3, 2), True)
    for tag, fn in enumerate(env.window_fns, 4):
        add(tlp.cfg_request(True, (CFG_BUS << 8) | fn, REG_BAR0, 0x0001, 15, 0xF, 0), True)
        add(tlp.with_prefix(tlp.completion(0x0100, (CFG_BUS << 8) | fn, tag, 0, 512, 0, 1),
                            env.stream[fn], 2), False, True)

    # CRS and a reserved status on a clear tag, poison and CRS on a stream tag,
    # a stream completion on the wrong stream, and two CplLk
    add(tlp.completion(0x0100, reqid, 0, 2, 4, 0, 0, data=False), True)
    add(tlp.completion(0x0100, reqid, 0, 3, 4, 0, 0, data=False), True)
    f2, s2 = env.run_vf2, env.stream[env.run_vf2]
    reqid2 = (CFG_BUS << 8) | f2
    add(tlp.with_prefix(poison(tlp.completion(0x0100, reqid2, 3, 0, 512, 0, 16), rng, 1.0),
                        s2, 2), True)
    add(tlp.with_prefix(tlp.completion(0x0100, reqid2, 3, 2, 4, 0, 0, data=False), s2, 2), True)
    add(tlp.with_prefix(poison(tlp.completion(0x0100, reqid2, 3, 0, 512, 0, 16), rng, 1.0),
                        (s2 + 1) % b["STREAM_N"], 2), True)
    add(tlp.completion(0x0100, reqid, 1, 0, 8, 0, 2, lock=True), True)
    add(tlp.completion(0x0100, fenced, 1, 0, 8, 0, 2, lock=True), True)

    # Two configuration reads in one beat
    add(tlp.cfg_request(False, (CFG_BUS << 8) | 0, 0, 0x0001, 6), True)
    add(tlp.cfg_request(False, (CFG_BUS << 8) | 1, 1, 0x0001, 7), False, True)

    # VF index beyond NumVFs, MSI-X table, malformed length, 4 KiB crossing, bad prefix
    beyond = VF_BAR0 + env.num_vfs * 0x10000
    add(tlp.mem_request(False, beyond + 0x40, 1, 0x0001, 8), True)
    add(tlp.mem_request(True, beyond + 0x40, 1, 0x0001, 9))
    add(tlp.mem_request(False, PF_BAR0 + 0xF0000, 1, 0x0001, 10))
    add(tlp.mem_request(False, PF_BAR0 + 0x40, 4, 0x0001, 11) + [0] * 40, True)
    add(tlp.mem_request(False, PF_BAR0 + 0xFFC, 2, 0x0001, 12))
    add(tlp.with_prefix(tlp.mem_request(False, PF_BAR0, 1, 0x0001, 13), 0, 1, ptype=0x9F))
    return cases, align, tight


def sriov_case(env):
    """SR-IOV write while VFs are locked, then a stream write to a running VF.
    It ends every VF lock, so it comes after the random part."""
    f2, s2 = env.run_vf2, env.stream[env.run_vf2]
    return [tlp.cfg_request(True, (CFG_BUS << 8), REG_SRIOV, 0x0001, 4, 0x3, 0x1),
            tlp.with_prefix(tlp.mem_request(True, VF_BAR0 + (f2 - 1) * 0x10000, 1, 0x0001, 5),
                            s2, 0)]


def probes(env):
    """Two TLPs for the latency measurement, each alone in its beat."""
    locked = next(fn for fn in range(1, env.n) if env.state[fn] in (LOCKED, RUN, ERROR)
                  and env.exists(fn))
    return [tlp.mem_request(True, PF_BAR0 + 0x80, 1, 0x0001, 0x20),
            tlp.cfg_request(True, (CFG_BUS << 8) | locked, REG_BAR0, 0x0001, 0x21, 0xF, 0x5)]


def hold_cases(env):
    """Configuration requests of one unlocked function for the request hold,
    each alone in its beat. Each case gives the TLP, whether it is a write,
    whether it is poisoned, and the cycle in which it reaches the router's
    first stage, counted from the decision cycle of the command. The first
    case arrives before its decision cycle, because the testbench measures
    the parser's latency with it."""
    target = (CFG_BUS << 8) | env.clear_fn
    plan = [(0, 0, -1), (0, 0, 0), (0, 0, 1), (1, 0, -1), (1, 0, 0), (1, 0, 1),
            (0, 1, -1), (1, 1, -1)]
    cases = []
    for number, (write, poisoned, offset) in enumerate(plan):
        t = tlp.cfg_request(bool(write), target, 1 if write else 0, 0x0001, 0x30 + number, 0x3,
                            0x0006)
        if poisoned:
            t[2] |= 0x40
        cases.append((t, write, poisoned, offset))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(tlp.BUILDS), default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    tlp.random.seed(args.seed)
    build = tlp.BUILDS[args.build]
    env = Env(build, rng)

    cases, align, tight = directed(env, rng)
    tlps = cases + [random_tlp(env, rng) for _ in range(args.count)]
    align.add(len(tlps))
    tight.add(len(tlps) + 1)
    tlps += sriov_case(env)
    probe_first = len(tlps)
    tlps += probes(env)
    align |= {probe_first, probe_first + 1}
    hold_first = len(tlps)
    holds = hold_cases(env)
    tlps += [t for t, _, _, _ in holds]
    align |= set(range(hold_first, len(tlps)))
    beats, _, _, recs = tlp.parse(tlps, build["SEG_N"], rng, 0.15, align, tight)
    beat_dw = tlp.SEG_DW * build["SEG_N"]
    probe_beat = recs[probe_first]["start"] // beat_dw

    out = dict(rtr=[], cfg=[], cpl=[], err=[], evt=[])
    for entry in recs[:hold_first]:
        route(env, entry, out)
    hold_start = [len(out[name]) for name in ("rtr", "cfg", "cpl", "evt", "err")]
    hold_start.insert(2, sum(1 for entry in out["cfg"] if entry[0]))
    for entry in recs[hold_first:]:
        route(env, entry, out)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "in.hex"), "w") as f:
        for b in beats:
            f.write(f"{b['data']:x} {b['sop']:x} {b['eop']:x} {b['ptr']:x}\n")
    with open(os.path.join(args.out, "env.hex"), "w") as f:
        n = env.n
        bits = lambda values, width: sum(v << (width * i) for i, v in enumerate(values))
        init = env.initial
        for value in (CFG_BUS, PF_BAR0, VF_BAR0, env.vf_en, env.vf_mse, env.num_vfs,
                      bits(env.mem_en, 1), bits(env.mps, 3), bits(init["state"], 2),
                      bits(init["bound"], 1), bits(init["stream"], build["STREAM_W"]),
                      bits(init["fence"], 1)):
            f.write(f"{value:x}\n")
        for t in env.initial_tags:
            f.write(f"{t['live']:x} {t['func']:x} {t['pv']:x} {t['ps']:x}\n")
    with open(os.path.join(args.out, "rtr.hex"), "w") as f:
        for rec, disp, dest, func, row, bad, chk, report in out["rtr"]:
            f.write(f"{rec:x} {disp:x} {dest:x} {func:x} {0 if row is None else row:x} "
                    f"{int(row is not None):x} {bad:x} {chk:x} {report:x}\n")
    with open(os.path.join(args.out, "cfg.hex"), "w") as f:
        for entry in out["cfg"]:
            f.write(" ".join(f"{v:x}" for v in entry) + "\n")
    with open(os.path.join(args.out, "cpl.hex"), "w") as f:
        for func, hdr in out["cpl"]:
            f.write(f"{func:x} {hdr:x}\n")
    with open(os.path.join(args.out, "err.hex"), "w") as f:
        for func, vfs in out["err"]:
            f.write(f"{func:x} {vfs:x}\n")
    with open(os.path.join(args.out, "evt.hex"), "w") as f:
        for func, code, hdr in out["evt"]:
            f.write(f"{func:x} {code:x} {hdr:x}\n")
    writes = sum(1 for entry in out["cfg"] if entry[0])
    with open(os.path.join(args.out, "count.txt"), "w") as f:
        f.write(f"{probe_beat} {len(out['cfg'])} {writes}\n")
        f.write(f"{env.fence_fn} {env.fence_lookups} {env.quiet_lookups}\n")
        f.write(f"{env.clear_fn} " + " ".join(str(n) for n in hold_start) + "\n")
    with open(os.path.join(args.out, "hold.txt"), "w") as f:
        for number, (_, write, poisoned, offset) in enumerate(holds):
            beat = recs[hold_first + number]["start"] // beat_dw
            f.write(f"{beat} {write} {poisoned} {offset}\n")


if __name__ == "__main__":
    main()
