# ============================================================================
# aer.py : AER registers, error logging and error messages
# ============================================================================
POISON, COMP_TIME, COMP_ABORT, UNX_COMP, MALF, UNSUP, IDE = 12, 14, 15, 16, 18, 20, 28
UNC_MASK = 0x1015D000
SEVER_RESET = 0x00040000

PF_HEADER = 0x14020001
VF_HEADER = 0x00020001

# PCI_STATUS error bits, as bits of the DW at 0x04
SIG_TARGET_ABORT = 1 << 27
REC_TARGET_ABORT = 1 << 28
REC_MASTER_ABORT = 1 << 29
SIG_SYSTEM_ERROR = 1 << 30
DETECTED_PARITY = 1 << 31
STATUS_ERR_MASK = 0xF8000000

# PCI_EXP_DEVSTA bits, as bits of the DW at 0x48
DEVSTA_NFED = 1 << 17
DEVSTA_FED = 1 << 18
DEVSTA_URD = 1 << 19
DEVSTA_ERR_MASK = 0x000E0000

# PCI_EXP_DEVCTL reporting enables and PCI_COMMAND SERR
NFERE, FERE, URRE = 0x2, 0x4, 0x8
COMMAND_SERR = 0x100

MSG_NONFATAL, MSG_FATAL = 0x31, 0x33
ANY_BIT = -1

# Sources of first-error records whose order the model knows. MMIO write
# responses return in the order of their writes, and each is logged at its B
# response, after the model has seen the W beats.
ORDERED = "mmio write"
SEEN = "seen"


def header_log(header):
    """Header log DWs of a TLP header, byte 0 in bits [31:24] of DW 0."""
    raw = bytes(header or b"")[:16].ljust(16, b"\0")
    return [int.from_bytes(raw[4 * k:4 * k + 4], "big") for k in range(4)]


class Aer:
    """Sticky AER registers of one function, cleared only by rst.

    status, pointer and header follow the model's own order of logging. The
    units of the design report on their own pipelines, which the model does
    not time against each other, so firsts holds every first-error record
    that the design may show: (held, pointer, header), with None where any
    value is accepted. maybe holds status bits that an error of free outcome
    may have set. sources gives the source of a held record that an ORDERED
    error logged, or SEEN for one read back from the design."""

    FIRSTS_MAX = 16

    def __init__(self, pf):
        self.pf = pf
        self.status = 0
        self.maybe = 0
        self.mask = 0
        self.sever = SEVER_RESET
        self.pointer = 0
        self.held = False
        self.header = [0] * 4
        self.firsts = {(False, 0, (0, 0, 0, 0))}
        self.sources = {}
        # PCI_STATUS and PCI_EXP_DEVSTA error bits are left unchecked once an
        # error of free outcome has been seen, until rst
        self.loose = False

    # Older name of loose. Setting it stands for an error of any bit and header.
    @property
    def unknown(self):
        return self.loose

    @unknown.setter
    def unknown(self, value):
        if value:
            self.may_log(ANY_BIT, None)

    def holds_first(self):
        return self.held

    def _capture(self, bit, header, source=None):
        """First-error records after an unmasked error, from every record, and
        the sources of the held ones."""
        record = (True, bit, None if header is None else tuple(header_log(header)))
        after = set()
        sources = {}

        def keep(kept, origin):
            if kept in after and sources.get(kept) != origin:
                origin = None
            after.add(kept)
            sources[kept] = origin

        for old in self.firsts:
            if not old[0]:
                keep(record, source)
                continue
            keep(old, self.sources.get(old))
            # A held record may still be replaced by an error that another unit
            # reported earlier than the model saw it, but never by a later
            # error of its own ordered source or one after a readback
            if source is None or self.sources.get(old) not in (source, SEEN):
                keep(record, source)
        if len(after) > self.FIRSTS_MAX:
            return {(True, None, None)}, {}
        return after, {kept: origin for kept, origin in sources.items() if origin is not None}

    def log(self, bit, header, source=None):
        self.status |= 1 << bit
        self.maybe &= ~(1 << bit)
        if self.mask >> bit & 1:
            return
        self.firsts, self.sources = self._capture(bit, header, source)
        if not self.holds_first():
            self.pointer = bit
            self.held = True
            self.header = header_log(header)

    def may_log(self, bit, header):
        """An error that the design may log or drop. A bit of None touches only
        PCI_STATUS, and ANY_BIT stands for any error."""
        self.loose = True
        if bit is None:
            return
        if bit == ANY_BIT:
            self.maybe |= UNC_MASK & ~self.status
            self.firsts |= {(True, None, None)}
        else:
            self.maybe |= (1 << bit) & ~self.status
            if not self.mask >> bit & 1:
                # The records kept as they were keep their sources
                records, _ = self._capture(bit, header)
                self.firsts |= records
        if len(self.firsts) > self.FIRSTS_MAX:
            self.firsts = {(True, None, None)}
            self.sources = {}

    def unlog(self, bit):
        """An error already logged that the design may not have reported."""
        self.loose = True
        if self.status >> bit & 1:
            self.status &= ~(1 << bit)
            self.maybe |= 1 << bit
        self.firsts.add((False, None, None))

    def _agreed(self, index):
        """Value of a first-error field that every record agrees on, or None."""
        values = set()
        for record in self.firsts:
            value = record[1] if index < 0 else (None if record[2] is None
                                                  else record[2][index])
            values.add(value)
        return values.pop() if len(values) == 1 else None

    def read(self, rel):
        """Value of the DW at rel from 0x100, and its checked mask."""
        table = {
            0x00: PF_HEADER if self.pf else VF_HEADER,
            0x04: self.status,
            0x08: self.mask,
            0x0C: self.sever,
        }
        if rel in table:
            mask = ~self.maybe & 0xFFFFFFFF if rel == 0x04 else 0xFFFFFFFF
            return table[rel], mask
        if rel == 0x18 or 0x1C <= rel <= 0x28:
            value = self._agreed(-1 if rel == 0x18 else (rel - 0x1C) // 4)
            return (0, 0) if value is None else (value, 0xFFFFFFFF)
        return 0, 0xFFFFFFFF

    def seen(self, status, pointer, header):
        """Registers read back by the testbench. Checks the first-error record
        against those the model accepts and follows what was read, so that a
        free outcome is decided from here on. Returns an error text or ''."""
        wrong = ""
        known = ~self.maybe & UNC_MASK
        if (status & known) != (self.status & known) or status & ~UNC_MASK:
            wrong = "status %08x, expected %08x with %08x free" % (status, self.status,
                                                                 self.maybe)
        header = tuple(header)
        if not any((p is None or p == pointer) and (h is None or h == header)
                   for _, p, h in self.firsts):
            wrong += "%sfirst error %d header %s, accepted %s" % (
                "; " if wrong else "", pointer, " ".join("%08x" % h for h in header),
                ", ".join("%s %s" % (p, "any" if h is None else
                                     " ".join("%08x" % d for d in h))
                          for _, p, h in sorted(self.firsts, key=str)))
        self.status = status & UNC_MASK
        self.maybe = 0
        self.pointer = pointer
        self.header = list(header)
        self.held = bool(self.status >> pointer & 1)
        self.firsts = {(self.held, pointer, header)}
        self.sources = {(self.held, pointer, header): SEEN} if self.held else {}
        return wrong

    def write(self, rel, bm, data):
        if rel == 0x04:
            clear = data & bm & UNC_MASK
            self.status &= ~clear
            self.maybe &= ~clear
            if self.held and not self.status >> self.pointer & 1:
                self.held = False
            left = self.status | self.maybe
            released = set()
            sources = {}
            for held, pointer, logged in self.firsts:
                record = (held, pointer, logged)
                if held and (clear >> pointer & 1 if pointer is not None
                             else not left):
                    held = False
                elif record in self.sources:
                    sources[record] = self.sources[record]
                released.add((held, pointer, logged))
            self.firsts = released
            self.sources = sources
        elif rel == 0x08:
            self.mask = (self.mask & ~(bm & UNC_MASK)) | (data & bm & UNC_MASK)
        elif rel == 0x0C:
            self.sever = (self.sever & ~(bm & UNC_MASK)) | (data & bm & UNC_MASK)


# ----------------------------------------------------------------------------
# Readback by the random test
# ----------------------------------------------------------------------------
# Cycles from the last beat of a TLP at s_rx within which its errors are
# taken as still unreported by the receive path
LINK_RESET_REACH = 256

# DWs that the random test reads from each function, from 0x100
READBACK = (0x04, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24, 0x28)


def readback_read(env, send, args):
    """Configuration read of one AER DW, kept so that aer_seen can follow it.
    'none' for a function that does not exist now."""
    f, rel = int(args[0], 0), int(args[1], 0)
    if not env.ep.cfg.exists(f):
        return "none"
    # A completion of a function bound to a failed stream is dropped at the
    # transmitter, so its log is read once the stream is up again
    ep = env.ep
    if ep.bound[f] and ep.failed[ep.stream_of[f]]:
        return "none"
    answer = send(env.cfg_read(f, 0x100 + rel))
    tag = (env.next_tag - 1) & 0xFF
    reads = env.__dict__.setdefault("aer_reads", {})
    reads[(f, rel)] = env.pending.get(tag)
    return answer


def readback_seen(env, send, args):
    """The reads of a function have completed: check the first-error record
    and follow it. Returns 'ok', 'none' or what is wrong."""
    f = int(args[0], 0)
    reads = env.__dict__.get("aer_reads", {})
    values = {}
    for rel in READBACK:
        entry = reads.pop((f, rel), None)
        done = None if entry is None else entry.get("done")
        if done is None or not done.has_data():
            return "none"
        values[rel] = int.from_bytes(bytes(done.data)[:4], "little")
    record = env.ep.cfg.aer[f]
    # An error of free outcome that the readback shows logged has raised the
    # AER event too
    if values[0x04] & record.maybe & UNC_MASK:
        env.ep.aer_event = True
    wrong = record.seen(values[0x04], values[0x18],
                        [values[rel] for rel in (0x1C, 0x20, 0x24, 0x28)])
    return wrong or "ok"


def link_reset_settle(env):
    """link_reset discards the TLPs still in the link and in the receive path,
    and ends every outstanding read. An error that the model logged for a TLP
    that had not left the receive path may therefore be lost, and a
    completion the host sends for a read taken just before may be unexpected."""
    events = env.ep.events
    since = env.now - LINK_RESET_REACH
    for record in env.sent.values():
        logged = record.get("events")
        if logged is None or logged[0] is not events:
            continue
        if record["last"] is not None and record["last"] < since:
            continue
        for event in events[logged[1]:logged[2]]:
            if event[0] == "aer":
                env.ep.cfg.aer[event[1]].unlog(event[2])
    for queue in env.dma_reads.values():
        for read in queue:
            if read["func"] < env.p.func_n:
                env.ep.cfg.aer[read["func"]].may_log(UNX_COMP, None)


def expected_first(env, send, args):
    """First error and header log of a function that every record agrees on,
    as 'pointer dw0 dw1 dw2 dw3', or 'free' when the outcome is open."""
    records = env.ep.cfg.aer[int(args[0], 0)].firsts
    if len(records) != 1:
        return "free"
    held, pointer, header = next(iter(records))
    if not held or pointer is None or header is None:
        return "free"
    return "%d %s" % (pointer, " ".join("%08x" % dw for dw in header))


def scrub_events(env, send, args):
    """IRQ_STATUS bit 5 as the model has it: a scrub follows every entry into
    ERROR and every function-level reset since the last clear."""
    events = env.ep.events
    mark = env.__dict__.get("scrub_mark")
    start = mark[1] if mark is not None and mark[0] is events else 0
    value = int(any(event[0] in ("error", "flr") for event in events[start:]))
    if args and args[0] == "clear":
        env.scrub_mark = (events, len(events))
    return "%d" % value


COMMANDS = {
    "aer_rd": readback_read,
    "aer_seen": readback_seen,
    "aer_expect": expected_first,
    "scrub_events": scrub_events,
}
