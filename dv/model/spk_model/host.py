# ============================================================================
# host.py : host, accelerator memories and scoreboards around the model
# ============================================================================
import copy
import os
import random
import sys

from . import aer, hold, tlps, wire
from .endpoint import RX, TX, Disposition, Endpoint, first_byte_lower, logged_header

HOST_RID = 0x0000
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3


class Environment:
    """Everything the testbench checks against: the endpoint model, the host
    with its memory and stream keys, and the accelerator's MMIO memory."""

    def __init__(self, params, seed=1):
        self.p = params
        self.rng = random.Random(seed)
        self.order_rng = random.Random(seed + 0x10000)
        self.ordering_counts = [0, 0, 0, 0, 0]
        self.quiesce_ends = []
        self.quiesce_gone = {}
        self.quiesce_counts = [0, 0]
        self.ep = Endpoint(params)
        self.now = 0
        self.passed = 0
        self.failed = 0
        self.quiet = not os.environ.get("SPK_MODEL_NOTES")
        self.key_table = {}
        self.host_ctr = {}
        self.host_set = [0] * params.stream_n
        self.tx_next = {}
        self.next_tag = 0
        self.next_id = 0
        self.in_link = 0
        self.sent = {}
        self.pending = {}
        self.acc_mem = {}
        self.host_mem = {}
        self.mmio_writes = []
        self.mmio_reads = []
        self.mmio_b_done = 0
        self.mmio_w_seen = 0
        self.posted_delivered = 0
        self.dma_writes = {}
        self.dma_reads = {}
        self.dma_order = {}
        self.dma_next = 0
        self.dma_mrd_by_tag = {}
        self.host_cpl = {}
        self.latency = {"rx": [], "tx": []}
        self.latency_check = True
        self.discards_seen = 0
        self.tx_count = 0
        self.fence_cycle = {}
        self.force_rcb = int(os.environ.get("SPK_FORCE_RCB", "0"))
        self.last_taken = None
        self.waiting = set()
        self.switch = {}
        self.release_all = False
        self.cpl_tail = 0
        self.cpl_cuts = []
        self.stale = []
        self.exhausted = set()
        self.latency_size = {}
        self.fenced_ever = set()
        self.mmio_slverr = 0
        self.mmio_b_plan = []
        self.mmio_w_header = None
        self.mmio_responses = []
        self.discards_of = {}
        self.aborts_of = {}
        self.cmd_fenced = []
        self.failed_retired = set()
        self.failed_retirements = 0
        self.latency_label = ""
        self.failed_reused = set()
        self.tx_gens = {}
        self.tx_used = set()
        self.fail_ident = {}
        self.fail_cycle = {}
        self.resets = 0
        self.wait_work = None
        self.reset_write = {}
        self.state_before_fence = {}
        self.races = []
        self.race = None
        self.cmd_status = 0
        self.binding_flux = {}

    # ------------------------------------------------------------------------
    # Checking
    # ------------------------------------------------------------------------
    def check(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            sys.stdout.write("ERROR cycle %d: %s\n" % (self.now, what))
            sys.stdout.flush()
        return condition

    def note(self, text):
        if not self.quiet:
            sys.stdout.write("model cycle %d: %s\n" % (self.now, text))
            sys.stdout.flush()

    # ------------------------------------------------------------------------
    # Keys
    # ------------------------------------------------------------------------
    def make_key(self, direction, s, sub, key_set, counter=None):
        key = bytes(self.rng.getrandbits(8) for _ in range(32))
        if counter is None:
            counter = self.rng.getrandbits(32)
        self.key_table[(direction, s, sub, key_set)] = (key, counter)
        return key, counter

    def key_loaded(self, direction, s, sub, key_set):
        key, counter = self.key_table[(direction, s, sub, key_set)]
        self.ep.key_load(direction, s, sub, key_set, key, counter)
        if direction == RX:
            self.host_ctr[(s, sub, key_set)] = counter
        else:
            self.tx_next[(s, sub, key_set)] = counter
            self.tx_generation(s, sub, key_set, key, counter)

    def stream_cleared(self, s):
        self.exhausted.discard(s)
        self.fail_ident.pop(s, None)
        self.fail_cycle.pop(s, None)
        for sub in range(3):
            for ks in range(2):
                self.host_ctr.pop((s, sub, ks), None)
                self.tx_next.pop((s, sub, ks), None)
        self.host_set[s] = 0

    # ------------------------------------------------------------------------
    # Transmit keys, counters and key-set switches
    # ------------------------------------------------------------------------
    def tx_generation(self, s, sub, key_set, key, counter):
        """A transmit key loaded. The key it replaces stays, since TLPs admitted
        with it before the load started still leave under it."""
        gens = self.tx_gens.setdefault((s, sub, key_set), [])
        gens.append({"key": bytes(key), "next": counter})

    def tx_seal(self, data, prefix):
        """Key of a stream TLP at m_tx, or None. The TLP must open under one key
        loaded for its stream, sub-stream and key set, carry the next counter of
        that key, and use a key and counter pair not seen before."""
        s, sub, ks, counter = prefix["stream"], prefix["sub"], prefix["key_set"], prefix["counter"]
        gens = self.tx_gens.get((s, sub, ks), [])
        if not self.check(gens, "tx TLP on stream %d sub %d set %d without a key"
                          % (s, sub, ks)):
            return None
        opened = None
        for gen in reversed(gens):
            if wire.open_tlp(gen["key"], data)[2] is not None:
                opened = gen
                break
        if not self.check(opened is not None, "tx tag failure on stream %d sub %d set %d "
                          "counter %#x" % (s, sub, ks, counter)):
            return None
        self.tx_key_zeroized(opened, s, sub, ks)
        age = len(gens) - 1 - gens.index(opened)
        self.check(counter == opened["next"],
                   "tx counter on stream %d sub %d set %d is %#x, expected %#x (key %d loads old)"
                   % (s, sub, ks, counter, opened["next"], age))
        self.check((opened["key"], counter) not in self.tx_used,
                   "tx counter %#x used twice with one key on stream %d sub %d set %d"
                   % (counter, s, sub, ks))
        self.tx_used.add((opened["key"], counter))
        opened["next"] = counter + 1
        if age == 0 and (s, sub, ks) in self.tx_next:
            self.tx_next[(s, sub, ks)] = counter + 1
        return opened["key"]

    def keyset_issued(self, s, old_set, new_set):
        """KEYSET issued: each sub-stream of s may show one switch point from
        old_set to new_set."""
        if old_set == new_set:
            return
        for sub in range(3):
            self.switch[(s, sub)] = (old_set, new_set)

    def keyset_settled(self, s):
        """No TLP of s with the old key set may follow, because every TLP that
        had been offered to the GCM before the switch has left."""
        for sub in range(3):
            self.switch.pop((s, sub), None)

    def tx_key_set_check(self, prefix):
        s, sub, ks = prefix["stream"], prefix["sub"], prefix["key_set"]
        current, switch = self.ep.tx_set[s], self.switch
        # The last beat of a TLP taken at the edge at which the testbench raises
        # link_reset can be reported after the model's reset, and the TLP left
        # under the key sets from before it
        if self.now == getattr(self, "link_reset_at", None):
            current, switch = self.sets_before_reset[0][s], dict(self.sets_before_reset[1])
        pending = switch.get((s, sub))
        if ks == current:
            switch.pop((s, sub), None)
        else:
            self.check(pending is not None and ks == pending[0],
                       "tx key set %d on stream %d sub %d, current set %d" % (ks, s, sub, current))

    def tx_keys_reset(self):
        """link_reset zeroizes every key and discards the transmit queues, and
        m_tx_valid is low while it is asserted. A TLP whose last beat is taken
        after the edge at which it was raised therefore never opens under a key
        loaded before it."""
        self.sets_before_reset = (list(self.ep.tx_set), dict(self.switch))
        for gens in self.tx_gens.values():
            for gen in gens:
                gen.setdefault("zeroized_at", self.now)

    def tx_key_zeroized(self, gen, s, sub, ks):
        reset_at = gen.get("zeroized_at")
        self.check(reset_at is None or self.now <= reset_at,
                   "tx TLP on stream %d sub %d set %d left at cycle %d under a key zeroized "
                   "by link_reset at cycle %d" % (s, sub, ks, self.now, reset_at or 0))

    def tx_stream_failed(self, s, cause):
        """The transmitter failed stream s (for example on a key found invalid),
        at a time the model does not see, so the fence of its functions is not
        timed."""
        before = list(self.ep.state)
        self.ep.fail_stream(s, cause)
        self.stream_failed(s)
        for g in range(self.p.func_n):
            if before[g] != 3 and self.ep.state[g] == 3:
                self.function_fenced(g)
                self.fence_cycle[g] = 1 << 62

    def rx_key_race_lost(self, s, idents):
        """The first TLP of a receive key race found its key invalid. It failed
        stream s with cause 5, and every later TLP of the race was dropped on the
        failed stream, so none of their writes reaches AXI."""
        idents = set(idents)
        first = min(idents)
        disp = self.sent[first]["disp"]
        dropped = [e for e in self.mmio_writes if e["ident"] in idents]
        self.mmio_writes[:] = [e for e in self.mmio_writes if e["ident"] not in idents]
        self.mmio_b_done += len(dropped)
        before = list(self.ep.state)
        self.ep.log_error(disp.func, aer.IDE, tlps.header_bytes(disp.tlp))
        self.ep.fail_stream(s, 5)
        self.stream_failed(s)
        for g in range(self.p.func_n):
            if before[g] != 3 and self.ep.state[g] == 3:
                self.fence_now(g)
        return len(dropped)

    # ------------------------------------------------------------------------
    # Sending to the block
    # ------------------------------------------------------------------------
    def alloc_tag(self):
        # A tag still awaiting its completion is skipped, as a host never
        # reuses an outstanding tag. Long runs wrap the tags within one read.
        for _ in range(256):
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) & 0xFF
            if tag not in self.pending:
                break
        return tag

    def protect(self, tlp, stream, key_set=None, counter=None, bad_tag=False, discard=0,
                sub=None, status=None):
        """Wire bytes of a TLP, clear or sealed with the host's receive keys.
        status rewrites the completion status, which reaches reserved values."""
        header = tlps.header_bytes(tlp)
        if status is not None:
            header = tlps.with_status(header, 0, status)
        payload = bytes(tlp.data) if tlp.has_data() else b""
        if sub is None:
            sub = tlps.sub_stream(tlp)
        return self.protect_raw(header, payload, stream, sub, key_set, counter, bad_tag, discard)

    def protect_raw(self, header, payload, stream, sub, key_set=None, counter=None,
                    bad_tag=False, discard=0):
        if stream is None:
            return bytes(header) + bytes(payload)
        if key_set is None:
            key_set = self.host_set[stream]
        entry = self.key_table.get((RX, stream, sub, key_set))
        key = entry[0] if entry else bytes(32)
        if counter is None:
            counter = self.host_ctr.get((stream, sub, key_set), 0)
            self.host_ctr[(stream, sub, key_set)] = (counter + 1) & wire.CTR_MAX
        integrity = self.ep.integrity[stream] if stream < self.p.stream_n else 0
        sealed = wire.seal(key, stream, sub, key_set, counter, header, payload, discard,
                           integrity)
        if bad_tag:
            sealed = sealed[:-1] + bytes([sealed[-1] ^ 0x01])
        return sealed

    def submit(self, data, waiting=()):
        """Record one TLP sent to the block and its expected outcome."""
        ident = self.next_id
        self.next_id += 1
        race = self.race if self.race is not None and self.race.open() else None
        snapshot = race.snapshot() if race is not None else None
        before = list(self.ep.fence)
        states_before = list(self.ep.state)
        disp = self.frame_malformed(data)
        if disp is None:
            disp = self.ep.receive(data, tuple(waiting) + tuple(self.waiting),
                                   self.completion_lookup)
        newly = [f for f in range(self.p.func_n) if not before[f] and self.ep.fence[f]]
        disp.ident = ident
        # The release limit holds for a path left idle, on the shortest stream TLP
        # The sweep of every payload size waits for an idle path before each TLP
        # A request held until a command ends holds every TLP behind it as well
        timed = self.release_all or (
            self.in_link == 0 and not self.mmio_writes and not self.mmio_reads and race is None
            and (disp.prefix is None or disp.tlp is None or len(bytes(disp.tlp.data)) <= 4))
        self.in_link += 1
        by_write = []
        if disp.tlp is not None and tlps.kind(disp.tlp) == "cfgwr":
            by_write = [f for f in newly if self.ep.state[f] == 3]
            for f in newly:
                if self.ep.state[f] != 3:
                    self.reset_write[f] = ident
        # Only a configuration write has a bound on its fence. A stream failure
        # fences its functions at the tag verdict, so their fence is not timed.
        timed_fence = newly if disp.tlp is not None and tlps.kind(disp.tlp) == "cfgwr" else []
        self.sent[ident] = {"disp": disp, "last": None, "fenced": timed_fence, "timed": timed,
                            "by_write": by_write,
                            "errors": {f: states_before[f] for f in range(self.p.func_n)
                                       if states_before[f] != 3 and self.ep.state[f] == 3}}
        if disp.stream_fail is not None:
            self.stream_failed(disp.stream_fail[0])
            self.fail_ident[disp.stream_fail[0]] = ident
        if disp.stream_fail is not None or disp.reason == "failed stream":
            self.completion_failed_stream(disp)
        for f in newly:
            self.function_fenced(f)
            # the 8-cycle limit counts from the last beat, which is not sent yet
            self.fence_cycle[f] = 1 << 62
            self.state_before_fence[f] = states_before[f]
        tlp = disp.tlp
        self.expect(disp, ident)
        self.note("send %d %s -> %s %s" % (ident, tlps.kind(tlp) if tlp else "bad",
                                           disp.action, disp.reason))
        if race is not None:
            race.offer(ident, data, disp, snapshot, tuple(waiting) + tuple(self.waiting))
        for earlier in self.races:
            earlier.follow(disp)
        if disp.action == "cfg" and tlps.kind(tlp) == "cfgrd":
            self.config_read_race(data, disp)
        if disp.credits is not None:
            credits = disp.credits
        else:
            credits = tlps.credits(tlp) if tlp else {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
        if disp.prefix is None and data[0] >> 5 == 4:
            credits = {"ph": 1, "pd": 0, "nph": 0, "npd": 0}
        return ident, credits

    def expect(self, disp, ident, transfers=True):
        """What the block owes for one disposition: its AXI transfers, unless
        they wait in line already, and its completion."""
        tlp = disp.tlp
        if disp.action == "deliver" and tlps.kind(tlp) == "mwr":
            self.posted_delivered += 1
            for addr, beats in disp.axi_writes if transfers else ():
                self.mmio_writes.append({"func": disp.func, "addr": addr, "beats": beats,
                                         "ident": ident})
        elif disp.action == "deliver":
            self.pending[tlp.tag] = {"kind": "mmio_read", "disp": disp, "blocks": [],
                                     "func": disp.func, "tlp": tlp}
            for index, (addr, beats) in enumerate(disp.axi_reads if transfers else ()):
                self.mmio_reads.append({"func": disp.func, "addr": addr, "beats": beats,
                                        "ident": ident, "tag": tlp.tag, "index": index,
                                        "after_writes": self.posted_delivered})
        elif disp.completion is not None:
            entry = {"kind": "single", "disp": disp, "expect": disp.completion,
                     "mask": getattr(disp, "mask", 0xFFFFFFFF), "stream": disp.completion_stream}
            if config_request(disp) and disp.func is not None and disp.func < self.p.func_n:
                self.config_binding(entry, disp.func)
            self.pending[tlp.tag] = entry
        elif disp.action == "cpl":
            self.completion_arrived(disp)

    def config_binding(self, entry, f):
        """Binding of f as a configuration completion is queued, and the
        protections that a change in flight may still give it."""
        entry["epoch"] = self.ep.binding_epoch[f]
        flux = set()
        if f in self.binding_flux:
            flux |= {self.binding_flux[f], None}
        if f in self.waiting or (self.ep.wait_cmd is not None and self.ep.wait_cmd[1] == f):
            flux.add(None)
            if tlps.kind(entry["disp"].tlp) == "cfgrd":
                flux.add(self.ep.protection_after_wait(f))
        entry["flux"] = flux

    def completion_streams(self, entry):
        """Protections that the completion of a pending entry may leave with.
        A configuration completion leaves under the binding recorded when it was
        queued, or clear once that binding has changed. A read is never held, so
        it may also be served after a change that the model takes later."""
        streams = {entry["stream"]}
        if "epoch" not in entry:
            return streams
        f = entry["disp"].func
        read = tlps.kind(entry["disp"].tlp) == "cfgrd"
        streams |= entry["flux"]
        if self.ep.binding_epoch[f] != entry["epoch"]:
            streams.add(None)
            if read:
                streams.add(self.ep.protection(f))
        # The design may have ended a waiting command before the model sees it
        if self.ep.wait_cmd is not None and self.ep.wait_cmd[1] == f:
            streams.add(None)
            if read:
                streams.add(self.ep.protection_after_wait(f))
        return streams

    def frame_malformed(self, data):
        """A TLP whose Length disagrees with its frame is dropped by the parser
        and logged as malformed in the PF, and moves no counter (section 8.3).
        Returns its disposition, or None for a TLP framed as its Length says."""
        data = bytes(data)
        prefix = wire.parse_prefix(data)
        if prefix is None and (not data or data[0] >> 5 == 4):
            return None
        start = 12 if prefix is not None else 0
        header = data[start:start + 16]
        if len(header) < 12:
            return None
        hdr_len = 4 * wire.header_dw(header)
        header = header[:hdr_len]
        framed = start + hdr_len + 4 * wire.length_dw(header)
        if prefix is not None:
            framed += wire.TAG_BYTES
        if len(data) == framed:
            return None
        disp = Disposition(None, prefix)
        disp.reason = "malformed length"
        disp.credits = tlps.header_credits(header)
        self.ep.log_error(0, aer.MALF, header)
        return disp

    def rx_done(self, ident, cycle):
        """Last beat of a TLP accepted. Returns the functions that a write in it
        fenced, for the testbench's fence checker."""
        if ident not in self.sent:
            return None
        self.in_link = max(self.in_link - 1, 0)
        self.sent[ident]["last"] = cycle
        for s, failing in self.fail_ident.items():
            if failing == ident:
                self.fail_cycle[s] = cycle
        for f in self.sent[ident]["fenced"]:
            self.fence_cycle[f] = cycle + 8
        if self.sent[ident]["by_write"]:
            return "fence " + " ".join("%d" % f for f in self.sent[ident]["by_write"])
        return None

    def function_fenced(self, f):
        """ERROR or a fence: what was queued for the function may or may not
        still happen, and what was refused must not."""
        self.fenced_ever.add(f)
        self.state_before_fence.pop(f, None)
        # A purged non-posted request, and a read whose data returns after the
        # fence, end with a CA completion. Its completer abort is logged with
        # the request's header at a time the model does not know.
        aborting = [e["disp"] for e in self.pending.values()
                    if e.get("func") == f or e["disp"].func == f]
        aborting += [self.sent[e["ident"]]["disp"] for e in self.mmio_reads
                     if e["func"] == f and e["ident"] in self.sent]
        headers = []
        for disp in aborting:
            header = logged_header(disp)
            if header not in headers:
                headers.append(header)
                self.ep.cfg.aer[f].may_log(aer.COMP_ABORT, header)
        for entry in self.ep.msix_out:
            if entry["func"] == f:
                entry["optional"] = True
        for entry in self.mmio_writes + self.mmio_reads:
            if entry["func"] == f:
                entry["optional"] = True
        for entry in self.pending.values():
            if entry.get("func") == f or (entry.get("disp") is not None
                                          and entry["disp"].func == f):
                entry["may_abort"] = True
        for record in self.dma_order.get("w", []):
            if record["func"] == f:
                record["resp"] = None
                record["optional"] = True
        for record in self.dma_order.get("r", []):
            if record["func"] == f:
                record["lenient"] = True

    def stream_failed(self, s):
        """A failed stream drops the completions still queued for it, so the
        host stops waiting for them."""
        for entry in self.pending.values():
            if entry["kind"] == "single":
                stream = entry["stream"]
            else:
                stream = entry["disp"].completion_stream
            if stream == s:
                entry["may_drop"] = True

    def keys_lost(self, s):
        """After ZEROIZE the next TLP of an active stream, in either direction,
        finds its key invalid and fails the stream. Which one comes first depends
        on timing, so the traffic of its functions may end either way."""
        if not self.ep.active[s] or self.ep.failed[s]:
            return
        self.tx_exhausted(s)
        self.stream_failed(s)
        for f in range(self.p.func_n):
            if self.ep.protection(f) == s:
                self.function_fenced(f)

    def fence_now(self, f):
        self.function_fenced(f)
        self.fence_cycle[f] = self.now + 8

    # ------------------------------------------------------------------------
    # Waits of LOCK, STOP and UNLOCK
    # ------------------------------------------------------------------------
    def wait_started(self, f):
        """Work of f under way when its command starts to wait. The function is
        quiescent only once all of it has finished, so the wait cannot end earlier."""
        self.wait_work = {
            "func": f,
            "resets": self.resets,
            "reads": [r for q in self.dma_reads.values() for r in q if r["func"] == f],
            "writes": [r for q in self.dma_writes.values() for r in q if r["func"] == f],
            "tags": [(tag, entry[1]) for tag, entry in self.dma_mrd_by_tag.items()
                     if entry[0]["func"] == f],
            "owed": self.quiesce_owed(f),
        }

    def race_open(self, op, f):
        self.race = hold.Race(self, op, f)
        self.races = [race for race in self.races if race.unresolved()] + [self.race]

    def config_read_race(self, data, disp):
        """A configuration read of a function whose last command still waits,
        or whose requests that met it are undecided. The read is never held but
        queues behind a held request, so its data may show which were held."""
        races = [race for race in self.races if race.func == disp.func]
        entry = self.pending.get(disp.tlp.tag)
        if not races or entry is None or entry.get("disp") is not disp:
            return
        race = races[-1]
        if not race.open() and not race.unresolved():
            return
        candidates = race.read_candidates(data, disp)
        if any(not self.completion_fits(c["expect"], disp.completion, disp.mask)
               for c in candidates[1:]):
            entry["candidates"] = candidates
            entry["race_read"] = race

    def command_done(self, status=None):
        """CMD_STATUS busy has fallen, with status when the testbench gives it.
        A waiting command takes effect. Returns the status it must end with."""
        race = self.race if self.race is not None and self.race.open() else None
        self.binding_flux = {}
        if race is not None:
            if status is not None:
                race.status_seen(status)
            race.ended = True
        wait = self.ep.wait_cmd
        ended = self.ep.finish_wait()
        if wait is not None:
            self.command_ended(wait[0], wait[1], ended)
        return self.cmd_status

    def command_ended(self, op, f, status):
        if status is None:
            return
        self.cmd_status = status
        self.waiting.discard(f)
        self.wait_ended(op, f, status)
        self.ep.msix_service()

    def decide_again(self, record):
        """A request that was held, decided under the state the command left."""
        ident = record["ident"]
        fenced = list(self.ep.fence)
        states = list(self.ep.state)
        mark = len(self.ep.events)
        disp = self.ep.receive(record["data"], tuple(self.waiting), replay=record["arrival"])
        disp.ident = ident
        sent = self.sent[ident]
        sent["disp"] = disp
        sent["events"] = (self.ep.events, mark, len(self.ep.events))
        sent["errors"] = {f: states[f] for f in range(self.p.func_n)
                          if states[f] != 3 and self.ep.state[f] == 3}
        for f in range(self.p.func_n):
            if not fenced[f] and self.ep.fence[f]:
                self.function_fenced(f)
                self.fence_cycle[f] = 1 << 62
        placeholders = record["placeholders"]
        if record.get("answered") and disp.action != "deliver":
            disp.completion = None
        self.expect(disp, ident, transfers=not placeholders)
        for placeholder in placeholders:
            placeholder.pop("race", None)
            if disp.action == "deliver":
                placeholder.pop("optional", None)
            else:
                for queue in (self.mmio_writes, self.mmio_reads):
                    queue[:] = [entry for entry in queue if entry is not placeholder]
        self.note("request %d held, then %s %s" % (ident, disp.action, disp.reason))

    def wait_ended(self, op, f, status):
        """The command's wait has ended with status."""
        work, self.wait_work = self.wait_work, None
        if status == 0 and op in (4, 5):
            # the fence is down, so a later STOP's drain is not held to an old limit
            self.fence_cycle.pop(f, None)
        if work is None or work["func"] != f or work["resets"] != self.resets or status != 0:
            return
        names = {2: "LOCK", 4: "STOP", 5: "UNLOCK"}
        for record in work["reads"]:
            self.check(not any(r is record for q in self.dma_reads.values() for r in q),
                       "%s of function %d ended before the R beats of DMA read ID %d at %#x"
                       % (names[op], f, record["id"], record["addr"]))
        for record in work["writes"]:
            self.check(record["b_done"],
                       "%s of function %d ended before the B of DMA write ID %d at %#x"
                       % (names[op], f, record["id"], record["addr"]))
        for tag, mrd in work["tags"]:
            entry = self.dma_mrd_by_tag.get(tag)
            self.check(entry is None or entry[1] is not mrd,
                       "%s of function %d ended with read tag %#x outstanding"
                       % (names[op], f, tag))
        self.quiesce_ended(names[op], f, work["owed"])

    # ------------------------------------------------------------------------
    # Transmit and MSI-X parts of quiescence
    # ------------------------------------------------------------------------
    def quiesce_owed(self, f):
        """TLPs of f that were requested before its command was written: DMA
        writes whose last W beat was taken, unsent MRds, completions of host
        memory requests whose last beat was taken, and interrupt MWrs that the
        MSI-X unit decided to send. Each must leave m_tx before the command ends."""
        self.quiesce_settle()
        owed = []
        for record in self.dma_order.get("w", []):
            if record["func"] == f and record["tlps"] and record["wlast"] is not None:
                owed.append(("write", record))
        for record in self.dma_order.get("r", []):
            if record["func"] == f:
                owed += [("read", mrd, record) for mrd in record["mrds"] if not mrd["sent"]]
        # Completions of configuration requests are not owed (section 6.2)
        for tag, entry in self.pending.items():
            disp = entry.get("disp")
            if disp is not None and disp.func == f and not config_request(disp) and \
                    self.sent.get(disp.ident, {}).get("last") is not None:
                owed.append(("completion", entry, tag))
        for entry in self.ep.msix_out:
            since = entry.get("since", ("model",))
            if entry["func"] == f and (
                    since[0] != "link" or self.sent.get(since[1], {}).get("last") is not None):
                owed.append(("msix", entry))
        return owed

    def msix_stamp(self, source):
        """Where the interrupt MWrs decided since the last stamp came from: a
        request taken on s_msix, a TLP sent to the block, or the model."""
        for entry in self.ep.msix_out:
            entry.setdefault("since", source)

    def quiesce_item(self, item):
        """Object, description, whether it has left, whether it must leave."""
        kind, obj = item[0], item[1]
        if kind == "write":
            return (obj, "MWr of DMA write ID %d at %#x" % (obj["id"], obj["addr"]),
                    not obj["tlps"], not obj.get("optional"))
        if kind == "read":
            return (obj, "MRd at %#x" % obj["addr"], obj["sent"],
                    not item[2].get("lenient") and not obj["failed"])
        if kind == "completion":
            return (obj, "completion of tag %#x" % item[2], self.pending.get(item[2]) is not obj,
                    not obj.get("may_drop"))
        return (obj, "MSI-X MWr of vector %d" % obj["vector"],
                not any(e is obj for e in self.ep.msix_out), not obj["optional"])

    def quiesce_ended(self, name, f, owed):
        """A TLP whose last beat is taken in the cycle that CMD_STATUS showed the
        end may still be reported after it, so the owed TLPs are judged from the
        next cycle on."""
        self.quiesce_ends.append({"name": name, "func": f, "end": self.now,
                                  "resets": self.resets, "owed": owed})
        self.quiesce_counts[0] += 1
        self.quiesce_counts[1] += len(owed)

    def quiesce_settle(self):
        ends, gone = self.quiesce_ends, self.quiesce_gone
        if not ends:
            return
        for record in [r for r in ends if r["end"] < self.now]:
            ends.remove(record)
            if record["resets"] != self.resets:
                continue
            for item in record["owed"]:
                obj, what, left, required = self.quiesce_item(item)
                if left:
                    continue
                if required:
                    self.check(False, "%s of function %d ended at cycle %d with its %s not sent"
                               % (record["name"], record["func"], record["end"], what))
                    continue
                # A fenced TLP not sent by the end was discarded, so a later
                # interrupt MWr of the vector is a new one
                gone[id(obj)] = (obj, what, record)
                if item[0] == "msix":
                    self.ep.msix_out[:] = [e for e in self.ep.msix_out if e is not obj]

    def quiesce_left(self, obj):
        """A TLP requested before LOCK, STOP or UNLOCK of its function that
        leaves m_tx after the command has ended."""
        gone = self.quiesce_gone
        if id(obj) not in gone or gone[id(obj)][0] is not obj:
            return
        _, what, record = gone.pop(id(obj))
        self.check(False, "%s of function %d left m_tx at cycle %d, after %s ended at cycle %d"
                   % (what, record["func"], self.now, record["name"], record["end"]))

    def release_latency(self, ident, cycle, what, checked=True):
        entry = self.sent.get(ident)
        if entry is None or entry["last"] is None:
            return
        value = cycle - entry["last"]
        self.latency["rx"].append(value)
        disp = entry["disp"]
        if disp.tlp is not None:
            size = len(bytes(disp.tlp.data))
            key = (tlps.kind(disp.tlp), size, self.latency_label)
            self.latency_size[key] = max(self.latency_size.get(key, 0), value)
        if self.latency_check and entry["timed"] and checked:
            self.check(value <= 24, "%s receive release took %d cycles" % (what, value))

    # Requests of the host
    def cfg_read(self, f, reg):
        tlp = tlps.cfg_read(HOST_RID, self.target_id(f), reg, self.alloc_tag())
        return tlps.pack(tlp)

    def cfg_write(self, f, reg, be, value, bus=None):
        tlp = tlps.cfg_write(HOST_RID, self.target_id(f, bus), reg, be, value, self.alloc_tag())
        return tlps.pack(tlp)

    def target_id(self, f, bus=None):
        bus = self.bus if bus is None else bus
        return (bus << 8) | (f & 0xFF)

    bus = 0x02

    def mem_write(self, f, offset, data, stream=None, fbe=None, lbe=None, key_set=None,
                  counter=None, bad_tag=False, discard=0, address=None, poison=False,
                  requester=HOST_RID):
        addr = self.ep.cfg.func_bar(f) + offset if address is None else address
        tlp = tlps.mem_write(requester, addr, data, fbe=fbe, lbe=lbe)
        tlp.ep = int(poison)
        return self.protect(tlp, stream, key_set, counter, bad_tag, discard)

    def other_tlp(self, kind, f, stream=None, code=0x19, tag=None):
        """A TLP outside the main request and completion path: a message, an I/O,
        locked or atomic request of the host to function f, or a CplLk to f."""
        tag = self.alloc_tag() if tag is None else tag
        bar = self.ep.cfg.func_bar(f) + 0x100
        if kind in ("msg", "vendor1"):
            data = tlps.message(HOST_RID, tlps.MSG_VENDOR_1 if kind == "vendor1" else code,
                                routing=3 if kind == "msg" else 4)
            return self.protect_raw(data[:16], b"", stream, 0)
        if kind == "cpllk":
            tlp = tlps.completion(HOST_RID, self.ep.cfg.rid(f), tag, tlps.CPL_SC, 4, 0)
            tlp.fmt_type = tlps.TlpType.CPL_LOCKED
            return self.protect_raw(tlps.header_bytes(tlp), b"", stream, 2)
        shapes = {
            "io_rd": (tlps.TlpType.IO_READ, 0x1000, b"", 0xF),
            "io_wr": (tlps.TlpType.IO_WRITE, 0x1004, bytes(range(4)), 0xF),
            "mrdlk": (tlps.TlpType.MEM_READ_LOCKED, bar + 6, b"", 0xC),
            "fetch_add": (tlps.TlpType.FETCH_ADD, bar, bytes(range(8)), 0),
            "swap": (tlps.TlpType.SWAP, bar + 8, bytes(range(4)), 0),
            "cas": (tlps.TlpType.CAS, bar + 16, bytes(range(16)), 0),
        }
        fmt_type, addr, data, fbe = shapes[kind]
        tlp = tlps.request(fmt_type, HOST_RID, addr, tag, data, fbe=fbe)
        return self.protect_raw(tlps.header_bytes(tlp), data, stream, 1)

    def completion_bogus(self, f, tag, stream=None):
        """A completion for a tag that no read of f left with."""
        tlp = tlps.completion(HOST_RID, self.ep.cfg.rid(f), tag, tlps.CPL_SC, 4, 0, bytes(4))
        return self.protect(tlp, stream)

    def mem_read(self, f, offset, nbytes, stream=None, key_set=None, address=None, poison=False,
                 fbe=None):
        addr = self.ep.cfg.func_bar(f) + offset if address is None else address
        tlp = tlps.mem_read(HOST_RID, addr, nbytes, self.alloc_tag())
        tlp.ep = int(poison)
        # a one-DW read with no enabled byte
        if fbe is not None:
            tlp.first_be = fbe
        return self.protect(tlp, stream, key_set)

    # ------------------------------------------------------------------------
    # Transmitted TLPs
    # ------------------------------------------------------------------------
    def tx_tlp(self, data, cycle):
        """Scoreboard of one TLP seen at m_tx."""
        self.tx_count += 1
        self.quiesce_settle()
        data = bytes(data)
        prefix = wire.parse_prefix(data)
        discard = False
        if prefix is not None:
            s, sub, ks = prefix["stream"], prefix["sub"], prefix["key_set"]
            key = self.tx_seal(data, prefix)
            if key is None:
                return
            if prefix["counter"] == wire.CTR_MAX:
                self.tx_exhausted(s)
            self.check(prefix["reserved"] == 0, "tx prefix reserved bits set")
            if prefix["integrity"] != self.ep.integrity[s]:
                self.check(False, "tx mode bit %d on stream %d, expected %d"
                           % (prefix["integrity"], s, self.ep.integrity[s]))
            self.tx_key_set_check(prefix)
            _, header, plain = wire.open_tlp(key, data)
            if is_message(header):
                if not prefix["discard"]:
                    self.tx_message(header, plain, s)
                return
            tlp = tlps.unpack(header, plain)
            self.check(sub == tlps.sub_stream(tlp), "tx sub-stream %d for %s"
                       % (sub, tlps.kind(tlp)))
            discard = bool(prefix["discard"])
            protection = s
        else:
            if is_message(data):
                self.tx_message(data[:4 * wire.header_dw(data)], data[4 * wire.header_dw(data):],
                                None)
                return
            tlp = tlps.unpack(data[:4 * wire.header_dw(data)], data[4 * wire.header_dw(data):])
            protection = None
        kind = tlps.kind(tlp)
        if kind in ("cpl", "cpld"):
            func = int(tlp.completer_id) & 0xFF
        else:
            func = int(tlp.requester_id) & 0xFF
        if discard:
            self.discards_seen += 1
            self.discards_of[func] = self.discards_of.get(func, 0) + 1
            self.note("tx discard TLP %s of function %d" % (kind, func))
            if kind == "mrd":
                self.dma_mrd_discarded(tlp)
            return
        # A fence lowered by UNLOCK, STOP or the end of a reset no longer applies
        if kind in ("mwr", "mrd") and func in self.fence_cycle and self.ep.fence[func]:
            self.check(cycle < self.fence_cycle[func],
                       "%s of fenced function %d first offered at cycle %d, fence from %d"
                       % (kind, func, cycle, self.fence_cycle[func]))
        if kind in ("cpl", "cpld"):
            self.tx_completion(tlp, protection)
        elif kind == "mwr":
            self.tx_mwr(tlp, func, protection, cycle)
        elif kind == "mrd":
            self.tx_mrd(tlp, func, protection, cycle)
        else:
            self.check(False, "unexpected tx TLP type %s" % kind)

    def tx_completion(self, tlp, protection):
        entry = self.pending.get(tlp.tag)
        record = entry.get("race") if entry is not None else None
        if record is not None and record["phase"] is None:
            def fits(expect, mask, streams):
                return protection in streams and self.completion_fits(tlp, expect, mask)
            self.race_of(record).completion(record, fits)
            if record["phase"] is None:
                record["answered"] = True
            entry = self.pending.get(tlp.tag)
        if entry is None and self.tolerated():
            return
        if not self.check(entry is not None, "completion with unknown tag %#x" % tlp.tag):
            return
        self.quiesce_left(entry)
        if entry["kind"] == "single":
            expect, mask = entry["expect"], entry["mask"]
            # A configuration completion keeps its data when its binding ends
            if entry.get("may_abort") and tlp.status == tlps.CPL_CA and "epoch" not in entry:
                self.check(not tlp.has_data(), "CA completion with data, tag %#x" % tlp.tag)
                self.count_abort(tlp)
                del self.pending[tlp.tag]
                return
            if "candidates" in entry:
                fitting = [c for c in entry["candidates"]
                           if self.completion_fits(tlp, c["expect"], c["mask"])]
                if fitting:
                    expect, mask = fitting[0]["expect"], fitting[0]["mask"]
                entry["race_read"].read_seen(entry, fitting)
            self.compare_completion(tlp, expect, mask)
            streams = self.completion_streams(entry)
            self.check(protection in streams,
                       "completion tag %#x protection %s, expected %s"
                       % (tlp.tag, protection, " or ".join(sorted(
                           "clear" if s is None else "stream %d" % s for s in streams))))
            del self.pending[tlp.tag]
            entry["done"] = tlp
            self.last_completion = tlp
            return
        # MMIO read: one completion per 64-byte block
        disp = entry["disp"]
        blocks = disp.read_blocks
        index = entry.setdefault("next", 0)
        if entry.get("error_at") == index:
            self.mmio_error_completion(tlp, entry, protection)
            return
        if not self.check(index < len(blocks), "extra completion for tag %#x" % tlp.tag):
            return
        block = blocks[index]
        req = entry["tlp"]
        # A fenced function's completions stay on its stream while it is bound
        self.check(protection == disp.completion_stream or (
                   entry.get("may_abort") and protection is None
                   and tlp.status == tlps.CPL_CA and self.binding_may_end(entry["func"])),
                   "read completion protection %s, expected %s"
                   % (protection, disp.completion_stream))
        if tlp.status != tlps.CPL_SC:
            self.check(entry.get("may_abort") and tlp.status == tlps.CPL_CA
                       and not tlp.has_data(), "read completion status %d" % tlp.status)
            self.count_abort(tlp)
            del self.pending[tlp.tag]
            for exp in list(self.mmio_reads):
                if exp["tag"] == tlp.tag:
                    self.mmio_reads.remove(exp)
            return
        data = block.get("data")
        if not self.check(data is not None, "read completion before its AXI read, tag %#x"
                          % tlp.tag):
            return
        expect = tlps.completion(self.ep.cfg.rid(entry["func"]), req.requester_id, req.tag,
                                 tlps.CPL_SC, block["byte_count"], block["lower"], data,
                                 attr=req.attr, tc=req.tc)
        enables = block["enables"]
        self.compare_completion(tlp, expect, None, enables)
        entry["next"] = index + 1
        if entry["next"] == len(blocks):
            del self.pending[tlp.tag]

    def race_of(self, record):
        return next(race for race in self.races if record in race.records)

    @staticmethod
    def completion_fits(got, expect, mask):
        """The fields and data that compare_completion checks agree."""
        fields = ("fmt", "type", "status", "byte_count", "lower_address", "tag", "tc",
                  "length", "bcm", "ep")
        if any(getattr(got, name) != getattr(expect, name) for name in fields):
            return False
        if int(got.attr) != int(expect.attr) or int(got.completer_id) != int(expect.completer_id):
            return False
        if int(got.requester_id) != int(expect.requester_id):
            return False
        if not expect.has_data():
            return True
        gd, ed = bytes(got.data), bytes(expect.data)
        return int.from_bytes(gd[:4], "little") & mask == int.from_bytes(ed[:4], "little") & mask

    def binding_may_end(self, f):
        """The binding has ended, or a PF reset will end it at a time the model
        does not see."""
        return not self.ep.bound[f] or (f > 0 and self.ep.flr_pending[0])

    def count_abort(self, tlp):
        func = int(tlp.completer_id) & 0xFF
        self.aborts_of[func] = self.aborts_of.get(func, 0) + 1

    def compare_completion(self, got, expect, mask=None, enables=None):
        fields = ("fmt", "type", "status", "byte_count", "lower_address", "tag", "tc",
                  "length", "bcm", "ep")
        for name in fields:
            a, b = getattr(got, name), getattr(expect, name)
            self.check(a == b, "completion tag %#x field %s is %s, expected %s"
                       % (expect.tag, name, a, b))
        self.check(int(got.attr) == int(expect.attr), "completion attr")
        self.check(int(got.completer_id) == int(expect.completer_id),
                   "completion completer id %#x, expected %#x"
                   % (int(got.completer_id), int(expect.completer_id)))
        self.check(int(got.requester_id) == int(expect.requester_id), "completion requester id")
        if expect.has_data():
            gd, ed = bytes(got.data), bytes(expect.data)
            if mask is not None:
                g = int.from_bytes(gd[:4], "little") & mask
                e = int.from_bytes(ed[:4], "little") & mask
                self.check(g == e, "completion data %#010x, expected %#010x (tag %#x)"
                           % (g, e, expect.tag))
            else:
                same = len(gd) == len(ed) and all(
                    gd[i] == ed[i] for i in range(len(ed)) if enables is None or enables[i])
                self.check(same, "completion data %s, expected %s" % (gd.hex(), ed.hex()))

    # ------------------------------------------------------------------------
    # Accelerator MMIO target
    # ------------------------------------------------------------------------
    def mmio_write(self, func, addr, length, size, burst, beats, first_cycle):
        """beats: list of (data int, strobe int) as they left the block. Returns
        False for a write started before a reset, whose response is discarded.
        mmio_w_header is left as the received header of the write matched."""
        self.mmio_w_header = None
        if not self.mmio_writes and self.tolerated():
            self.note("MMIO write after a reset at %#x" % addr)
            return False
        if not self.check(self.mmio_writes, "unexpected MMIO write at %#x function %d"
                          % (addr, func)):
            return
        while (len(self.mmio_writes) > 1 and self.mmio_writes[0].get("optional")
               and (func, addr) != (self.mmio_writes[0]["func"], self.mmio_writes[0]["addr"])):
            passed = self.mmio_writes.pop(0)
            if "race" in passed:
                self.race_of(passed["race"]).transfer(passed, False)
            else:
                self.mmio_b_done += 1
        exp = self.mmio_writes[0]
        if "race" in exp and (func, addr) == (exp["func"], exp["addr"]):
            self.race_of(exp["race"]).transfer(exp, True)
            if exp.get("optional"):
                self.check(False, "MMIO write at %#x function %d of a request that was held "
                           "and then not delivered" % (addr, func))
                return True
        self.mmio_writes.pop(0)
        sent = self.sent.get(exp["ident"])
        if sent is not None and sent["disp"].tlp is not None:
            self.mmio_w_header = logged_header(sent["disp"])
        self.check("passed_by" not in exp or (func, addr) != (exp["func"], exp["addr"]),
                   "MMIO write at %#x function %d after DMA read data at %#x that waited for it"
                   % (addr, func, exp.get("passed_by", 0)))
        if exp.get("optional") and (func, addr) != (exp["func"], exp["addr"]):
            self.check(False, "unexpected MMIO write at %#x function %d after a fence"
                       % (addr, func))
            return
        self.check(func == exp["func"] and addr == exp["addr"],
                   "MMIO write function %d address %#x, expected %d %#x"
                   % (func, addr, exp["func"], exp["addr"]))
        self.check(size == 3 and burst == 1, "MMIO write size %d burst %d" % (size, burst))
        self.check(length + 1 == len(exp["beats"]) and len(beats) == len(exp["beats"]),
                   "MMIO write %d beats, expected %d" % (len(beats), len(exp["beats"])))
        # The beats of a write that meets the fence of its function on AXI carry
        # no enabled byte from the fence on
        cut = exp.get("optional") and any(strobe == 0 and exp["beats"][index]
                                          for index, (_, strobe)
                                          in enumerate(beats[:len(exp["beats"])]))
        for index, (data, strobe) in enumerate(beats[:len(exp["beats"])]):
            lanes = exp["beats"][index]
            if cut and strobe == 0:
                continue
            estrobe = sum(1 << lane for lane in lanes)
            self.check(strobe == estrobe, "MMIO write beat %d strobe %#x, expected %#x"
                       % (index, strobe, estrobe))
            for lane, value in lanes.items():
                got = (data >> (8 * lane)) & 0xFF
                if not self.check(got == value, "MMIO write beat %d lane %d is %#x, expected %#x"
                                  % (index, lane, got, value)):
                    break
            word = (exp["addr"] // 8 + index) * 8
            for lane in range(8):
                if strobe >> lane & 1:
                    self.acc_mem[(func, word + lane)] = (data >> (8 * lane)) & 0xFF
        self.mmio_w_seen += 1
        self.release_latency(exp["ident"], first_cycle, "MMIO write")
        return True

    def mmio_write_response(self, func, started):
        """B response of the write just matched: the next of mmio_b_plan, or
        SLVERR while mmio_slverr counts. An error response is logged with the
        write's own header, except for a write started before link_reset."""
        resp = RESP_OKAY
        if func < self.p.func_n and self.mmio_b_plan:
            resp = self.mmio_b_plan.pop(0)
        elif func < self.p.func_n and self.mmio_slverr:
            self.mmio_slverr -= 1
            resp = RESP_SLVERR
        if resp == RESP_OKAY:
            self.mmio_responses.append((func, False))
            return resp
        logged = started is not False
        if logged:
            self.ep.log_error(func, aer.COMP_ABORT, self.mmio_w_header, source=aer.ORDERED)
        self.mmio_responses.append((func if self.ep.cfg.exists(func) else 0, logged))
        return resp

    def mmio_b(self):
        self.mmio_b_done += 1
        if self.mmio_responses:
            self.mmio_responses.pop(0)

    def mmio_responses_lost(self):
        """link_reset discards the responses of MMIO transfers still on AXI, so
        an error response that the model logged may never be logged."""
        for index, (f, logged) in enumerate(self.mmio_responses):
            if logged:
                self.ep.cfg.aer[f].unlog(aer.COMP_ABORT)
            self.mmio_responses[index] = (f, False)

        # A read error is logged here when its AR is taken, but the block logs
        # it at the failing R beat, which link_reset may discard. Until its
        # error completion has been seen, the error is therefore free.
        for entry in self.pending.values():
            if entry["kind"] != "mmio_read" or "error_at" not in entry:
                continue
            f = entry["func"]
            if not (f < self.p.func_n and self.ep.cfg.exists(f)):
                f = 0
            bit = aer.COMP_ABORT if entry["error_status"] == tlps.CPL_CA else aer.UNSUP
            self.ep.cfg.aer[f].unlog(bit)

    def acc_byte(self, func, addr):
        if (func, addr) not in self.acc_mem:
            self.acc_mem[(func, addr)] = (addr * 7 + func * 13 + 0x5A) & 0xFF
        return self.acc_mem[(func, addr)]

    def mmio_read(self, func, addr, length, size, burst, first_cycle):
        """Returns the read data beats for the AR."""
        word = addr & ~7
        beats = [int.from_bytes(bytes(self.acc_byte(func, word + 8 * b + i) for i in range(8)),
                                "little") for b in range(length + 1)]
        if not self.mmio_reads and self.tolerated():
            return beats
        if not self.check(self.mmio_reads, "unexpected MMIO read at %#x function %d"
                          % (addr, func)):
            return beats
        while (len(self.mmio_reads) > 1 and self.mmio_reads[0].get("optional")
               and (func, addr) != (self.mmio_reads[0]["func"], self.mmio_reads[0]["addr"])):
            passed = self.mmio_reads.pop(0)
            if "race" in passed:
                self.race_of(passed["race"]).transfer(passed, False)
        exp = self.mmio_reads[0]
        if "race" in exp and (func, addr) == (exp["func"], exp["addr"]):
            self.race_of(exp["race"]).transfer(exp, True)
            if exp.get("optional"):
                self.check(False, "MMIO read at %#x function %d of a request that was held "
                           "and then not delivered" % (addr, func))
                return beats
        self.mmio_reads.pop(0)
        self.check(func == exp["func"] and addr in (exp["addr"], exp["addr"] & ~7),
                   "MMIO read function %d address %#x, expected %d %#x"
                   % (func, addr, exp["func"], exp["addr"]))
        self.check(length + 1 == exp["beats"] and size == 3 and burst == 1,
                   "MMIO read at %#x len %d size %d burst %d, expected %d beats at %#x"
                   % (addr, length, size, burst, exp["beats"], exp["addr"]))
        # A write of a fenced function that is still listed may have been dropped,
        # which counts as finished
        dropped = sum(1 for e in self.mmio_writes if e.get("optional") and "race" not in e
                      and e["ident"] < exp["ident"])
        self.check(self.mmio_b_done + dropped >= exp["after_writes"],
                   "MMIO read issued before the B of an earlier posted write")
        entry = self.pending.get(exp["tag"])
        if entry is not None and entry["kind"] == "mmio_read":
            block = entry["disp"].read_blocks[exp["index"]]
            req = entry["tlp"]
            raw = b"".join(b.to_bytes(8, "little") for b in beats)
            start = block["lo"] - word
            block["data"] = raw[start:start + 4 * block["dw"]]
            from .endpoint import byte_enables
            enables = byte_enables(req.length, req.first_be, req.last_be)
            first_index = (block["lo"] - entry["disp"].offset)
            block["enables"] = enables[first_index:first_index + 4 * block["dw"]]
            if exp["index"] == 0:
                self.release_latency(exp["ident"], first_cycle, "MMIO read")
        return beats

    def mmio_read_error(self, func, addr, resp):
        """An AXI read of a block answered with SLVERR (2) or DECERR (3). The read
        ends with one CA or UR completion without data after the completions of
        its earlier blocks, and the data of its later blocks is discarded."""
        for tag, entry in self.pending.items():
            if entry["kind"] != "mmio_read" or entry["func"] != func:
                continue
            blocks = entry["disp"].read_blocks
            hits = [i for i, b in enumerate(blocks) if b["lo"] & ~7 == addr & ~7]
            if not hits or "error_at" in entry:
                continue
            index = hits[0]
            entry["error_at"] = index
            entry["error_status"] = tlps.CPL_CA if resp == 2 else tlps.CPL_UR
            for exp in self.mmio_reads:
                if exp["tag"] == tag and exp["index"] > index:
                    exp["optional"] = True
            header = logged_header(entry["disp"])
            if resp == 2:
                self.ep.log_error(func, aer.COMP_ABORT, header, ca_sent=True)
            else:
                self.ep.log_error(func, aer.UNSUP, header)
            return True
        self.check(False, "MMIO read error at %#x of function %d with no read" % (addr, func))
        return False

    def mmio_error_completion(self, tlp, entry, protection):
        req = entry["tlp"]
        byte_count = req.get_be_byte_count() or 1
        lower = first_byte_lower(req)
        index = entry.get("error_at", 0)
        if index > 0:
            # after partial completions the error carries the bytes still owed
            # and the address of the failing block (section 9.2)
            block = entry["disp"].read_blocks[index]
            byte_count = block["byte_count"]
            lower = block["lower"]
        expect = tlps.completion(self.ep.cfg.rid(entry["func"]), req.requester_id, req.tag,
                                 entry["error_status"], byte_count, lower,
                                 attr=req.attr, tc=req.tc)
        self.compare_completion(tlp, expect)
        self.check(protection == entry["disp"].completion_stream,
                   "error completion protection %s, expected %s"
                   % (protection, entry["disp"].completion_stream))
        del self.pending[tlp.tag]
        self.mmio_reads[:] = [e for e in self.mmio_reads if e["tag"] != tlp.tag]

    # ------------------------------------------------------------------------
    # Accelerator DMA
    # ------------------------------------------------------------------------
    def dma_refused(self, func, addr, beats, size, burst, before_fence=False):
        p, cfg, ep = self.p, self.ep.cfg, self.ep
        if size != p.dma_size or burst != 1 or addr % p.bus_bytes:
            return True
        if func >= p.func_n or not cfg.exists(func):
            return True
        if not cfg.bus_master(func):
            return True
        if before_fence:
            state, fence = self.state_before_fence.get(func, ep.state[func]), False
        else:
            state, fence = ep.state[func], ep.fence[func]
        if state in (1, 3) or fence or func in self.waiting:
            return True
        return False

    def dma_may_pass(self, refused, func, addr, beats, size, burst):
        """A TLP sent to the block but not yet taken may have fenced the
        function here, so a request that the design takes before that TLP
        arrives is still accepted (section 6.3)."""
        return (refused and self.fence_settling(func)
                and not self.dma_refused(func, addr, beats, size, burst, before_fence=True))

    def fence_settling(self, f):
        """A fence that a received TLP raised may not be up in the design yet, so
        a DMA request of the function taken now may be refused or not."""
        return (f < self.p.func_n and self.ep.fence[f] and f in self.fence_cycle
                and self.now < self.fence_cycle[f] + 64)

    def dma_write(self, ident, func, addr, beats, size=None, burst=1, data=None):
        """New DMA write burst. Returns its data (hex) and the expected response."""
        size = self.p.dma_size if size is None else size
        nbytes = beats * self.p.bus_bytes
        if data is None:
            data = bytes(self.rng.getrandbits(8) for _ in range(nbytes))
        refused = self.dma_refused(func, addr, beats, size, burst)
        may_pass = self.dma_may_pass(refused, func, addr, beats, size, burst)
        # A write whose B has come and whose MWrs have all left can match no
        # later TLP or check, so it is dropped to keep the scans short
        order = self.dma_order.setdefault("w", [])
        order[:] = [r for r in order if r["tlps"] or not r["b_done"]]
        # The transmit limit holds from an idle path to the first TLP of the write
        busy = any(r["tlps"] for r in self.dma_order.get("w", []))
        busy = busy or any(not m["sent"] for r in self.dma_order.get("r", [])
                           for m in r.get("mrds", []))
        record = {"timed": not busy, "first": True,
                  "id": ident, "func": func, "addr": addr, "data": data, "tlps": [],
                  "resp": RESP_SLVERR if refused else RESP_OKAY, "b_done": False,
                  "protection": self.ep.protection(func), "wlast": None, "order": self.dma_next}
        self.dma_next += 1
        if not refused or may_pass:
            mps = self.ep.cfg.mps(func)
            pos = addr
            while pos < addr + nbytes:
                end = min((pos // mps + 1) * mps, addr + nbytes)
                record["tlps"].append((pos, data[pos - addr:end - addr]))
                pos = end
        if record["protection"] in self.exhausted or self.fence_settling(func):
            record["optional"] = True
            record["resp"] = None
        self.dma_writes.setdefault(ident, []).append(record)
        self.dma_order.setdefault("w", []).append(record)
        self.posted_budget(record["protection"])
        return data, record["resp"]

    def posted_budget(self, s):
        """The stream fails when a posted TLP reaches counter assignment with the
        sub-stream exhausted, which can be before the last counter is seen at
        m_tx, so from the write that overruns the counter on, the stream may
        fail at any time."""
        if s is None or s in self.exhausted:
            return
        upcoming = self.tx_next.get((s, 0, self.ep.tx_set[s]))
        if upcoming is None:
            return
        pending = sum(len(r["tlps"]) for r in self.dma_order.get("w", [])
                      if r["protection"] == s)
        if upcoming + pending - 1 > wire.CTR_MAX:
            self.tx_exhausted(s)

    def dma_wlast(self, ident, cycle):
        for record in self.dma_writes.get(ident, []):
            if record["wlast"] is None:
                record["wlast"] = cycle
                return

    def dma_b(self, ident, resp):
        queue = self.dma_writes.get(ident, [])
        if not self.check(queue, "DMA B with ID %d and no write" % ident):
            return
        record = queue.pop(0)
        self.check(record["resp"] is None or resp == record["resp"], "DMA B resp %d, expected %s (ID %d address %#x)"
                   % (resp, record["resp"], ident, record["addr"]))
        record["b_done"] = True

    def tx_mwr(self, tlp, func, protection, cycle):
        data = bytes(tlp.data)
        if self.tx_msix(tlp, func, protection):
            return
        # An optional write that a fence dropped can share its address with a
        # later write of the function, so the write whose data matches is
        # taken first, and a required write before an optional one
        heads = [record for record in self.dma_order.get("w", [])
                 if record["func"] == func and record["tlps"] and record["tlps"][0][0] == tlp.address]
        heads.sort(key=lambda record: (record["tlps"][0][1] != data, bool(record.get("optional"))))
        # a write that its function's command should have drained matches last
        heads.sort(key=lambda record: (record["tlps"][0][1] != data,
                                       id(record) in self.quiesce_gone))
        if heads:
            record = heads[0]
            self.quiesce_left(record)
            addr, expect = record["tlps"].pop(0)
            self.check(data == expect, "MWr data at %#x differs" % addr)
            self.check(int(tlp.attr) == 0 and int(tlp.tc) == 0,
                       "MWr attr %d tc %d, expected zero" % (int(tlp.attr), int(tlp.tc)))
            self.check(tlp.first_be == 0xF and tlp.last_be == (0xF if tlp.length > 1 else 0),
                       "MWr byte enables %x %x" % (tlp.first_be, tlp.last_be))
            self.check(protection == record["protection"],
                       "MWr protection %s, expected %s" % (protection, record["protection"]))
            self.check(int(tlp.requester_id) == self.ep.cfg.rid(func),
                       "MWr requester id %#x" % int(tlp.requester_id))
            self.check(wire.header_dw(tlps.header_bytes(tlp)) == (3 if addr < 1 << 32 else 4),
                       "MWr header size")
            for i, byte in enumerate(data):
                self.host_mem[addr + i] = byte
            first, record["first"] = record["first"], False
            if first and record["wlast"] is not None:
                value = cycle - record["wlast"]
                self.latency["tx"].append(value)
                if self.latency_check and record["timed"]:
                    self.check(value <= 30, "transmit latency %d cycles" % value)
            return
        for record in self.dma_order.get("w", []):
            if record["func"] == func and record.get("optional"):
                for index, (addr, expect) in enumerate(record["tlps"]):
                    if addr == tlp.address:
                        self.quiesce_left(record)
                        del record["tlps"][index]
                        return
        if self.tolerated():
            return
        self.check(False, "unexpected MWr at %#x from function %d" % (tlp.address, func))

    def tx_msix(self, tlp, func, protection):
        """An interrupt MWr: one DW to the address of an expected vector."""
        out = self.ep.msix_out
        match = [e for e in out if e["func"] == func and tlp.length == 1
                 and (e["addr"] is None or e["addr"] == tlp.address)]
        if not match:
            return False
        exact = [e for e in match if e["addr"] is not None]
        pool = exact or match
        entry = pool[0]
        # Requests taken while a command of their function ran may each leave
        # under either state, and those of a fence may be dropped, so a fixed
        # entry of the same protection is taken first and a free one after it
        if any("protections" in e for e in pool):
            fixed = [e for e in pool if "protections" not in e and e["protection"] == protection]
            free = [e for e in pool if protection in e.get("protections", ())]
            entry = (fixed or free or pool)[0]
        self.quiesce_left(entry)
        out.remove(entry)
        data = int.from_bytes(bytes(tlp.data)[:4], "little")
        if entry["data"] is not None:
            self.check(data == entry["data"], "MSI-X MWr of function %d vector %d data %#x, "
                       "expected %#x" % (func, entry["vector"], data, entry["data"]))
        self.check(tlp.first_be == 0xF and tlp.last_be == 0 and tlp.tag == 0
                   and int(tlp.attr) == 0 and int(tlp.tc) == 0,
                   "MSI-X MWr fields BE %x/%x tag %d attr %d tc %d" % (
                       tlp.first_be, tlp.last_be, tlp.tag, int(tlp.attr), int(tlp.tc)))
        self.check(int(tlp.requester_id) == self.ep.cfg.rid(func),
                   "MSI-X MWr requester id %#x" % int(tlp.requester_id))
        self.check(wire.header_dw(tlps.header_bytes(tlp)) == (3 if tlp.address < 1 << 32 else 4),
                   "MSI-X MWr header size")
        self.check(protection in entry.get("protections", (entry["protection"],))
                   or entry["optional"] and "protections" not in entry,
                   "MSI-X MWr of function %d protection %s, expected %s"
                   % (func, protection, entry["protection"]))
        self.msix_seen = getattr(self, "msix_seen", 0) + 1
        return True

    def tx_message(self, header, payload, protection):
        """ERR_NONFATAL or ERR_FATAL from the PF, matched by class."""
        header = bytes(header)
        code = header[7]
        fatal = code == aer.MSG_FATAL
        self.check(code in (aer.MSG_NONFATAL, aer.MSG_FATAL), "message code %#x" % code)
        self.check(header[0] == 0x30 and not payload, "message Fmt/Type %#x, %d payload bytes"
                   % (header[0], len(payload)))
        self.check(int.from_bytes(header[4:6], "big") == self.ep.cfg.rid(0)
                   and header[6] == 0 and header[1] & 0x70 == 0 and header[2] & 0x30 == 0
                   and header[8:16] == bytes(8),
                   "message header %s" % header.hex())
        self.check(protection == self.ep.protection(0), "message protection %s, expected %s"
                   % (protection, self.ep.protection(0)))
        self.messages_seen = getattr(self, "messages_seen", 0) + 1
        if self.ep.message_sent(fatal) or self.tolerated():
            return
        self.check(False, "unexpected %s message" % ("ERR_FATAL" if fatal else "ERR_NONFATAL"))

    def host_byte(self, addr):
        if addr not in self.host_mem:
            self.host_mem[addr] = (addr * 11 + (addr >> 8) * 3 + 0x33) & 0xFF
        return self.host_mem[addr]

    def dma_read(self, ident, func, addr, beats, size=None, burst=1):
        size = self.p.dma_size if size is None else size
        nbytes = beats * self.p.bus_bytes
        refused = self.dma_refused(func, addr, beats, size, burst)
        may_pass = self.dma_may_pass(refused, func, addr, beats, size, burst)
        record = {"id": ident, "func": func, "addr": addr, "nbytes": nbytes, "mrds": [],
                  "resp": RESP_SLVERR if refused and not may_pass else RESP_OKAY, "beats": beats,
                  "protection": self.ep.protection(func), "data": {}, "next_beat": 0,
                  "writes_before": [w for w in self.dma_order.get("w", []) if w["b_done"]]}
        if not refused or may_pass:
            mrrs = self.ep.cfg.mrrs(func)
            pos = addr
            while pos < addr + nbytes:
                end = min((pos // mrrs + 1) * mrrs, addr + nbytes)
                record["mrds"].append({"addr": pos, "len": end - pos, "tag": None,
                                       "failed": False, "sent": False})
                pos = end
        if record["protection"] in self.exhausted or self.fence_settling(func):
            record["lenient"] = True
        self.dma_reads.setdefault(ident, []).append(record)
        self.dma_order.setdefault("r", []).append(record)
        return record["resp"]

    def tx_mrd(self, tlp, func, protection, cycle):
        nbytes = tlp.get_be_byte_count()
        # A read taken while a fence was settling may never leave and can
        # share its address with a later read of the function, so the MRd of
        # the right length is taken first, and a required read before that one
        heads = [(record, mrd) for record in self.dma_order.get("r", []) if record["func"] == func
                 for mrd in record["mrds"] if not mrd["sent"] and mrd["addr"] == tlp.address]
        heads.sort(key=lambda head: (head[1]["len"] != nbytes, bool(head[0].get("lenient"))))
        heads.sort(key=lambda head: (head[1]["len"] != nbytes, id(head[1]) in self.quiesce_gone))
        if heads:
            record, mrd = heads[0]
            self.quiesce_left(mrd)
            mrd["sent"] = True
            self.check(nbytes == mrd["len"], "MRd of %d bytes, expected %d"
                       % (nbytes, mrd["len"]))
            self.check(protection == record["protection"],
                       "MRd protection %s, expected %s"
                       % (protection, record["protection"]))
            self.check(tlp.tag < self.p.tag_n, "MRd tag %d" % tlp.tag)
            self.check(int(tlp.attr) == 0 and int(tlp.tc) == 0,
                       "MRd attr %d tc %d, expected zero" % (int(tlp.attr), int(tlp.tc)))
            self.check(tlp.tag not in self.dma_mrd_by_tag,
                       "MRd tag %d reused while outstanding" % tlp.tag)
            if tlp.tag in self.failed_retired:
                self.failed_reused.add(tlp.tag)
            if hasattr(self, "tags_seen"):
                self.tags_seen.add(tlp.tag)
            for w in record["writes_before"]:
                self.check(not w["tlps"] or w.get("optional"),
                           "MRd passed the MWr of a finished write")
            mrd["tag"] = tlp.tag
            mrd["protection"] = protection
            mrd["data"] = bytes(self.host_byte(mrd["addr"] + i)
                                for i in range(mrd["len"]))
            self.dma_mrd_by_tag[tlp.tag] = (record, mrd)
            self.r_left_before_mrd(record, mrd)
            self.queue_host_completions(tlp, mrd, func, protection)
            return
        if self.tolerated() or any(r["func"] == func and r.get("lenient")
                                   for r in self.dma_order.get("r", [])):
            self.queue_host_completions(tlp, {"addr": tlp.address, "len": nbytes,
                                              "data": bytes(nbytes)}, func, protection)
            return
        self.check(False, "unexpected MRd at %#x from function %d" % (tlp.address, func))

    def dma_mrd_discarded(self, tlp):
        """A discard MRd retires its tag and its read ends with SLVERR."""
        func = int(tlp.requester_id) & 0xFF
        for record in self.dma_order.get("r", []):
            for mrd in record["mrds"]:
                if record["func"] == func and not mrd["sent"] and mrd["addr"] == tlp.address:
                    self.quiesce_left(mrd)
                    mrd["sent"] = True
                    mrd["failed"] = True
                    return

    def queue_host_completions(self, tlp, mrd, func, protection):
        rcb = self.force_rcb or self.rng.choice((64, 128))
        pieces = []
        pos, end = mrd["addr"], mrd["addr"] + mrd["len"]
        if self.cpl_tail and self.cpl_tail <= mrd["len"]:
            if self.cpl_tail < mrd["len"]:
                pieces.append((pos, end - self.cpl_tail))
            pieces.append((end - self.cpl_tail, end))
            pos = end
        elif self.cpl_cuts:
            # the rest after the last cut splits as the root port splits it
            for cut in [c for c in self.cpl_cuts if c < mrd["len"]]:
                pieces.append((pos, mrd["addr"] + cut))
                pos = mrd["addr"] + cut
        while pos < end:
            stop = min((pos // rcb + 1) * rcb, end)
            if not self.force_rcb and self.rng.random() < 0.3:
                stop = min(stop + rcb, end)
            pieces.append((pos, stop))
            pos = stop
        cpls = []
        for lo, hi in pieces:
            data = mrd["data"][lo - mrd["addr"]:hi - mrd["addr"]]
            cpl = tlps.completion(HOST_RID, self.ep.cfg.rid(func), tlp.tag, tlps.CPL_SC,
                                  end - lo, lo & 0x7F, data)
            cpls.append({"tlp": cpl, "stream": protection})
        self.draw_ordering(cpls)
        self.host_cpl[tlp.tag] = cpls

    def host_cpl_next(self, func=None):
        """Oldest waiting read and its next completion, without taking it."""
        for tag, queue in self.host_cpl.items():
            if queue and (func is None
                          or int(queue[0]["tlp"].requester_id) & 0xFF == func):
                return tag, queue[0]
        return None, None

    def stash_completions(self, func):
        """The host keeps the completions of a function's waiting reads, to send
        them later as stale ones."""
        for tag in list(self.host_cpl):
            queue = self.host_cpl[tag]
            if queue and int(queue[0]["tlp"].requester_id) & 0xFF == func:
                self.stale.extend(queue)
                del self.host_cpl[tag]
        return len(self.stale)

    def stale_pop(self):
        if not self.stale:
            return None
        item = self.stale.pop(0)
        return self.protect(item["tlp"], item["stream"])

    def tx_exhausted(self, s):
        """After the all-ones counter of a sub-stream of s, any queued request of
        a function bound to s may be discarded before counter assignment, and the
        stream may fail at any time, so DMA may end with SLVERR."""
        self.exhausted.add(s)
        for f in range(self.p.func_n):
            if self.ep.protection(f) == s:
                for record in self.dma_order.get("w", []):
                    if record["func"] == f and not record["b_done"]:
                        record["optional"] = True
                        record["resp"] = None
                for record in self.dma_order.get("r", []):
                    if record["func"] == f:
                        record["lenient"] = True

    def host_cpl_take(self, tag, bad_tag=False, stream=None, clear=False, garbage=False,
                      status=None, poison=False, count_off=0, lower_off=0, copy=False):
        """count_off and lower_off move the byte count and lower address off the
        bytes the read expects, and copy sends a completion the host adds to
        those it owes."""
        item = self.host_cpl[tag][0] if tag is not None else self.last_taken
        count = (item["tlp"].byte_count + count_off) & 0xFFF
        lower = (item["tlp"].lower_address + lower_off) & 0x7F
        if status is not None:
            # An error status ends the read, so the rest of its completions go
            tlp = item["tlp"]
            if not copy:
                del self.host_cpl[tag]
            known = status if status in tlps.CPL_STATUSES else tlps.CPL_UR
            ended = tlps.completion(tlp.completer_id, tlp.requester_id, tlp.tag, known,
                                    count, lower)
            ended.ep = int(poison)
            prot = None if clear else (item["stream"] if stream is None else stream)
            return self.protect(ended, prot, status=status, bad_tag=bad_tag)
        if tag is not None and not garbage and not copy:
            self.last_taken = item
            self.host_cpl[tag].pop(0)
            if not self.host_cpl[tag]:
                del self.host_cpl[tag]
        tlp = item["tlp"]
        if garbage:
            tlp = tlps.completion(tlp.completer_id, tlp.requester_id, tlp.tag, tlps.CPL_SC,
                                  tlp.byte_count, tlp.lower_address,
                                  bytes(self.rng.getrandbits(8) for _ in range(len(tlp.data))))
        if poison or count_off or lower_off:
            tlp = tlps.completion(tlp.completer_id, tlp.requester_id, tlp.tag, tlps.CPL_SC,
                                  count, lower, bytes(tlp.data))
            tlp.ep = int(poison)
        prot = None if clear else (item["stream"] if stream is None else stream)
        return self.protect(tlp, prot, bad_tag=bad_tag)

    def host_cpl_pop(self, choice=None):
        """Next host completion to send, picked among the reads waiting."""
        tags = [t for t, q in self.host_cpl.items() if q]
        if not tags:
            return None
        tag = tags[self.rng.randrange(len(tags))] if choice is None else choice
        item = self.host_cpl[tag].pop(0)
        if not self.host_cpl[tag]:
            del self.host_cpl[tag]
        return self.protect(item["tlp"], item["stream"])

    def completion_lookup(self, disp):
        """The router's tag lookup of a received completion. It runs ahead of the
        stream checks, logs what the router reports at once and returns the
        verdict that the rest of the completion's handling follows."""
        tlp = disp.tlp
        status = tlp.status if disp.raw_status is None else disp.raw_status
        func = int(tlp.requester_id) & 0xFF
        header = logged_header(disp)
        entry = self.dma_mrd_by_tag.get(tlp.tag)

        # an outstanding tag of its function, with the read's protection
        named = False
        mrd = None
        if entry is not None:
            record, mrd = entry
            if func == record["func"]:
                if mrd["protection"] is None:
                    named = disp.prefix is None
                else:
                    named = disp.prefix is not None and disp.prefix["stream"] == mrd["protection"]
        disp.mrd = mrd if named else None
        fenced = func < self.p.func_n and (self.ep.fence[func] or self.ep.state[func] == 3)

        # Fenced, or after its read failed: dropped without logging. A completion
        # that directly follows the configuration write that fenced its function
        # is held for one cycle by the router, so it is taken here in link order.
        if named and fenced:
            disp.reason = "fenced"
            if self.reset_settling(func) and (status != tlps.CPL_SC or tlp.ep
                                              or not self.fits(mrd, tlp)):
                # the router may still take it as unfenced and log its error
                self.ep.cfg.aer[func].may_log(
                    aer.POISON if tlp.ep else aer.UNX_COMP if status == tlps.CPL_CRS
                    or not self.fits(mrd, tlp) else None, header)
            self.count_bytes(mrd, tlp)
            self.retire(tlp.tag)
            return "fenced"
        if named and mrd.get("timed_out"):
            disp.reason = "orphaned by timeout"
            self.log_unexpected(func, header)
            return "unexpected"
        if named and mrd.get("failed"):
            disp.reason = "after failure"
            if status != tlps.CPL_SC:
                # ends the read once its stream checks pass
                return "after failure end"
            self.count_bytes(mrd, tlp)
            self.retire(tlp.tag)
            return "after failure"

        # CRS is reported with the status, after the tag of a stream completion
        if status == tlps.CPL_CRS and named:
            return "crs"

        # Byte count and lower address bind only a Successful Completion that
        # is not poisoned, since no other completion writes data
        ok = False
        if named:
            remaining = mrd["len"] - mrd.get("got", 0)
            next_addr = mrd["addr"] + mrd.get("got", 0)
            disp.agree = tlp.byte_count == remaining and tlp.lower_address == next_addr & 0x7F
            ok = disp.agree or status != tlps.CPL_SC or bool(tlp.ep)
        if not ok:
            disp.reason = "unexpected completion"
            self.log_unexpected(func, header)
            return "unexpected"

        # The root port splits a read only at its 64-byte completion boundary.
        # The breaking completion's bytes count as arrived.
        if status == tlps.CPL_SC and disp.agree and len(tlp.data) < remaining \
                and (next_addr + len(tlp.data)) % 64:
            disp.reason = "unexpected completion"
            mrd["failed"] = True
            self.count_bytes(mrd, tlp)
            self.log_unexpected(func, header)
            return "unexpected"
        return "accept"

    def reset_settling(self, f):
        """The router holds a completion only behind a write that causes ERROR.
        The fence of an Initiate FLR write comes up to 4 cycles after its last
        beat, so a completion that reaches the router before then may miss it."""
        ident = self.reset_write.get(f)
        if ident is None or ident not in self.sent:
            return False
        last = self.sent[ident]["last"]
        return last is None or self.now <= last + 4

    @staticmethod
    def fits(mrd, tlp):
        """Byte count and lower address as expected, and split on the boundary."""
        got = mrd.get("got", 0)
        remaining = mrd["len"] - got
        next_addr = mrd["addr"] + got
        if tlp.byte_count != remaining or tlp.lower_address != next_addr & 0x7F:
            return False
        return len(tlp.data) >= remaining or (next_addr + len(tlp.data)) % 64 == 0

    def completion_failed_stream(self, disp):
        """A stream completion that its stream checks dropped. When the router had
        accepted it, its read fails and its bytes count as arrived."""
        if getattr(disp, "lookup", None) not in ("accept", "crs"):
            return
        disp.mrd["failed"] = True
        self.count_bytes(disp.mrd, disp.tlp)
        self.retire(disp.tlp.tag)

    def completion_arrived(self, disp):
        """A completion that passed its stream checks, or a clear one: what it
        logs, whether its data may reach R, and what it counts toward the
        retirement of its tag."""
        if not hasattr(disp, "lookup"):
            disp.lookup = self.completion_lookup(disp)
        tlp = disp.tlp
        status = tlp.status if disp.raw_status is None else disp.raw_status
        func = int(tlp.requester_id) & 0xFF
        disp.accepted = False
        disp.action = "drop"
        mrd = disp.mrd

        # CRS answers configuration requests only, so it is unexpected, and it
        # still fails and ends a read that it names
        if disp.lookup == "crs":
            disp.reason = "unexpected completion"
            mrd["failed"] = mrd["ended"] = True
            self.log_unexpected(func, logged_header(disp))
            return
        if disp.lookup == "after failure end":
            mrd["failed"] = True
            if status != tlps.CPL_SC:
                mrd["ended"] = True
            self.retire(tlp.tag)
            return
        if disp.lookup != "accept":
            return

        disp.accepted = True
        disp.action = "cpl"
        mrd["last_ident"] = disp.ident

        # A poisoned completion logs as poisoned only, and its status still ends the read
        if tlp.ep:
            mrd["failed"] = True
            if disp.agree:
                mrd["got"] = mrd.get("got", 0) + len(tlp.data)
            if status != tlps.CPL_SC:
                mrd["ended"] = True
            self.ep.log_error(func, aer.POISON, logged_header(disp))
            return
        if status != tlps.CPL_SC:
            bit = aer.REC_TARGET_ABORT if status == tlps.CPL_CA else aer.REC_MASTER_ABORT
            self.ep.cfg.funcs[func].status_err |= bit
            mrd["failed"] = mrd["ended"] = True
            return
        self.ordering_arrived(mrd, tlp)
        if not int(tlp.attr) & 2:
            mrd["pseq"] = self.posted_delivered
            mrd["pseq_ident"] = disp.ident
        mrd["got"] = mrd.get("got", 0) + len(tlp.data)

    def log_unexpected(self, func, header):
        if func < self.p.func_n and (self.ep.fence[func] or self.ep.state[func] == 3
                                     or func in self.fenced_ever):
            # fenced, or a tag the fence orphaned: dropped silently
            self.ep.cfg.aer[func].may_log(aer.UNX_COMP, header)
        else:
            self.ep.log_error(func, aer.UNX_COMP, header)

    def count_bytes(self, mrd, tlp):
        """A completion of a failed or orphaned read counts toward its tag when
        its byte count and lower address agree with what the tag expects."""
        got = mrd.get("got", 0)
        if mrd.get("ended") or got >= mrd["len"]:
            return
        if tlp.byte_count == mrd["len"] - got and \
                tlp.lower_address == (mrd["addr"] + got) & 0x7F:
            mrd["got"] = got + len(tlp.data)

    def tag_done(self, mrd, record):
        """Every byte arrived or none expected. Timeouts, fences and resets hold
        their tags for a time that the model does not follow, so they count as done."""
        if not mrd.get("failed") or mrd.get("ended") or mrd.get("timed_out"):
            return True
        if record.get("lenient") or record["func"] in self.fenced_ever:
            return True
        return mrd.get("got", 0) >= mrd["len"]

    def retire(self, tag):
        entry = self.dma_mrd_by_tag.get(tag)
        if entry is None:
            return
        record, mrd = entry
        if not mrd.get("r_done") or not self.tag_done(mrd, record):
            return
        del self.dma_mrd_by_tag[tag]
        if mrd.get("failed") and not mrd.get("ended"):
            self.failed_retired.add(tag)
            self.failed_retirements += 1
        self.note("tag %#x retired%s" % (tag, " after failure" if mrd.get("failed") else ""))

    def r_left_before_mrd(self, record, mrd):
        """A fence can end a read on AXI with SLVERR while its MRd still waits
        at m_tx, and STOP lets that MRd drain, so its tag then waits only for
        its bytes."""
        if record["next_beat"] * self.p.bus_bytes >= mrd["addr"] + mrd["len"] - record["addr"]:
            mrd["r_done"] = True

    def r_done(self, mrd):
        """The R beats of an MRd have left."""
        if mrd["tag"] is None or mrd.get("r_done"):
            return
        mrd["r_done"] = True
        self.retire(mrd["tag"])

    # ------------------------------------------------------------------------
    # Attributes of the host's completions
    # ------------------------------------------------------------------------
    def draw_ordering(self, cpls):
        """Relaxed Ordering and ID-based Ordering drawn for each completion of a
        read, so the completions of one read mix them. Only Relaxed Ordering
        lets read data pass a posted write (section 10.1)."""
        for item in cpls:
            attr = 2 if self.order_rng.random() < 0.5 else 0
            if self.order_rng.random() < 0.25:
                attr |= 4
            item["tlp"].attr = attr

    def ordering_arrived(self, mrd, tlp):
        counts = self.ordering_counts
        counts[0] += 1
        counts[1] += bool(int(tlp.attr) & 2)
        counts[2] += bool(int(tlp.attr) & 4)
        if not int(tlp.attr) & 2:
            mrd["strict_seen"] = True
        elif mrd.get("strict_seen") and not mrd.get("mixed"):
            mrd["mixed"] = True
            counts[3] += 1
        mrd["posted_all"] = self.posted_delivered
        mrd["posted_all_ident"] = mrd.get("last_ident", 0)

    def ordering_released(self, mrd):
        """Read data released ahead of the B of a posted write received before
        one of its completions, which only Relaxed Ordering allows."""
        dropped = sum(1 for e in self.mmio_writes if e.get("optional") and "race" not in e
                      and e["ident"] < mrd.get("posted_all_ident", 0))
        if self.mmio_b_done + dropped < mrd.get("posted_all", 0):
            self.ordering_counts[4] += 1

    def ordering_summary(self):
        counts = self.ordering_counts
        if not counts[0]:
            return ""
        return ("host completions %d, relaxed %d, ID-based %d, reads with relaxed after "
                "strict %d, reads released ahead of a posted write %d" % tuple(counts))

    # ------------------------------------------------------------------------
    # DMA read data
    # ------------------------------------------------------------------------
    def dma_r(self, ident, data, resp, last):
        queue = self.dma_reads.get(ident, [])
        if not self.check(queue, "DMA R with ID %d and no read" % ident):
            return
        record = queue[0]
        beat = record["next_beat"]
        record["next_beat"] += 1
        bb = self.p.bus_bytes
        if record.get("lenient") and (resp == RESP_SLVERR or not record["mrds"]):
            self.check(data == 0, "DMA R beat with SLVERR after a reset carries data")
        elif record["resp"] != RESP_OKAY:
            self.check(resp == RESP_SLVERR and data == 0,
                       "refused DMA read beat resp %d data nonzero %d" % (resp, data != 0))
        else:
            lo = record["addr"] + beat * bb
            mrd = next(m for m in record["mrds"] if m["addr"] <= lo < m["addr"] + m["len"])
            if mrd.get("failed"):
                self.check(resp == RESP_SLVERR and data == 0, "failed read beat resp %d" % resp)
            elif self.check(mrd.get("data") is not None,
                            "DMA R beat before its MRd left (ID %d)" % ident):
                # A posted write of a fenced function that is still listed may
                # have been dropped, which counts as finished. Should it reach AXI
                # later, the read data has passed it.
                dropped = [e for e in self.mmio_writes if e.get("optional") and "race" not in e
                           and e["ident"] < mrd.get("pseq_ident", 0)]
                self.check(self.mmio_b_done + len(dropped) >= mrd.get("pseq", 0),
                           "DMA read data passed a posted write (B %d of %d)"
                           % (self.mmio_b_done, mrd.get("pseq", 0)))
                for entry in dropped:
                    entry["passed_by"] = lo
                off = lo - mrd["addr"]
                if off < bb and not mrd.get("released") and "last_ident" in mrd:
                    mrd["released"] = True
                    self.ordering_released(mrd)
                    # checked only in the sweep, where every read has an idle path
                    self.release_latency(mrd["last_ident"], self.now, "DMA read data",
                                         self.release_all)
                expect = int.from_bytes(mrd["data"][off:off + bb], "little")
                self.check(resp == RESP_OKAY, "DMA R resp %d at %#x" % (resp, lo))
                self.check(data == expect, "DMA R data at %#x differs" % lo)
        if record["resp"] == RESP_OKAY and record["mrds"]:
            lo = record["addr"] + beat * bb
            for mrd in record["mrds"]:
                if mrd["tag"] is not None and lo + bb >= mrd["addr"] + mrd["len"] > lo:
                    self.r_done(mrd)
        self.check(bool(last) == (record["next_beat"] == record["beats"]),
                   "DMA RLAST on beat %d of %d" % (beat, record["beats"]))
        if record["next_beat"] == record["beats"]:
            queue.pop(0)
            for mrd in record["mrds"]:
                self.r_done(mrd)

    # ------------------------------------------------------------------------
    # Resets
    # ------------------------------------------------------------------------
    def link_reset_cut(self, full=False):
        """A reset discards every TLP whose last beat the block has not taken,
        so the ERROR entries and stream failures that the model gave such a TLP
        never happen. Each function goes back to its state before that TLP,
        for link_reset to send it to ERROR with its own cause."""
        cut = [ident for ident, entry in self.sent.items()
               if entry["last"] is None and not entry.get("cut")]
        for ident in sorted(cut):
            entry = self.sent[ident]
            entry["cut"] = True
            if full:
                continue
            for f, state in entry["errors"].items():
                if self.ep.state[f] == 3:
                    self.ep.state[f] = state
                    self.ep.cause[f] = 0
            fail = entry["disp"].stream_fail
            if fail is not None and self.fail_ident.get(fail[0]) == ident:
                self.ep.failed[fail[0]] = False
                self.ep.fail_cause[fail[0]] = 0
        if not full and cut and not any(self.ep.failed):
            self.ep.irq_events &= ~(1 << 4)

    def link_reset_flush(self, full=False):
        """Buffers and queues are lost. Transfers already on AXI may still end,
        and outstanding DMA reads end with SLVERR or their data."""
        self.mmio_writes.clear()
        self.mmio_reads.clear()
        self.pending.clear()
        self.races = []
        self.race = None
        self.host_cpl.clear()
        self.dma_mrd_by_tag.clear()
        self.in_link = 0
        self.resets += 1
        self.tolerate_until = self.now + 400
        for entry in self.ep.msix_out + self.ep.messages:
            entry["optional"] = True
        if full:
            self.posted_delivered = 0
            self.mmio_b_done = 0
            self.mmio_responses.clear()
        else:
            self.posted_delivered = self.mmio_b_done
        for record in self.dma_order.get("w", []):
            record["tlps"] = []
        if full:
            self.dma_writes.clear()
            self.dma_reads.clear()
            self.dma_order.clear()
            return
        for queue in self.dma_writes.values():
            for record in queue:
                record["resp"] = None
        for queue in self.dma_reads.values():
            for record in queue:
                record["lenient"] = True

    def tolerated(self):
        return self.now <= getattr(self, "tolerate_until", -1)

    # ------------------------------------------------------------------------
    # Summary
    # ------------------------------------------------------------------------
    def idle(self):
        """Nothing left that the block still owes."""
        self.quiesce_settle()
        left = []
        writes = [e for e in self.mmio_writes if not e.get("optional")]
        reads = [e for e in self.mmio_reads if not e.get("optional")]
        if writes:
            left.append("%d MMIO writes" % len(writes))
        if reads:
            left.append("%d MMIO reads" % len(reads))
        owed = [(tag, entry) for tag, entry in self.pending.items()
                if not entry.get("may_drop")]
        if owed:
            left.append("%d completions (%s)" % (len(owed), " ".join(
                "tag %#x %s" % (tag, self.describe(entry)) for tag, entry in owed[:4])))
        for queue in self.dma_writes.values():
            if queue:
                left.append("DMA B")
                break
        for queue in self.dma_reads.values():
            if queue:
                left.append("DMA R")
                break
        if self.host_cpl:
            left.append("host completions")
        msix = [e for e in self.ep.msix_out if not e["optional"]]
        if msix:
            left.append("%d MSI-X MWrs (function %d vector %d first)"
                        % (len(msix), msix[0]["func"], msix[0]["vector"]))
        # A message that may or may not come is forgotten after a few idle polls
        for entry in [e for e in self.ep.messages if e["optional"]]:
            entry["polls"] = entry.get("polls", 0) + 1
            if entry["polls"] > 3:
                self.ep.messages.remove(entry)
        messages = [e for e in self.ep.messages if not e["optional"]]
        if messages:
            left.append("%d error messages (function %d first)"
                        % (len(messages), messages[0]["func"]))
        return left

    def owed(self, f):
        """What the block still owes for the requests of function f: MMIO
        transfers, completions and error messages that must come."""
        count = sum(1 for e in self.mmio_writes + self.mmio_reads
                    if e["func"] == f and not e.get("optional"))
        count += sum(1 for e in self.pending.values() if not e.get("may_drop") and (
            e.get("func") == f or (e.get("disp") is not None and e["disp"].func == f)))
        count += sum(1 for e in self.ep.messages if e["func"] == f and not e["optional"])
        return count

    def race_phase(self, ident):
        """How a request that met LOCK, STOP or UNLOCK of its function was
        decided: as it arrived, held, still open, or the same either way."""
        for race in self.races + ([self.race] if self.race is not None else []):
            for record in race.records:
                if record["ident"] == ident:
                    return record["phase"] or "open"
        return "same"

    def describe(self, entry):
        disp = entry.get("disp")
        if disp is None or disp.tlp is None:
            return entry.get("kind", "?")
        return "%s %s func %s" % (tlps.kind(disp.tlp), disp.action, disp.func)

    def latency_table(self):
        """Worst receive release per TLP kind and payload size, and its spread."""
        if not self.latency_size:
            return "no samples"
        spread = {}
        for value in self.latency_size.values():
            spread[value] = spread.get(value, 0) + 1
        worst = max(self.latency_size.items(), key=lambda item: item[1])
        kind, size, label = worst[0]
        return "max %d (%s %d bytes%s) over %d cases, cycles:count %s" % (
            worst[1], kind, size, " " + label if label else "", len(self.latency_size),
            " ".join("%d:%d" % (v, spread[v]) for v in sorted(spread)))

    def latency_summary(self):
        rx, tx = self.latency["rx"], self.latency["tx"]
        text = []
        if rx:
            text.append("rx release min %d max %d over %d" % (min(rx), max(rx), len(rx)))
        if tx:
            text.append("tx min %d max %d over %d" % (min(tx), max(tx), len(tx)))
        if self.ordering_summary():
            text.append(self.ordering_summary())
        if self.quiesce_counts[0]:
            text.append("waits checked %d with %d TLPs owed" % tuple(self.quiesce_counts))
        return ", ".join(text) if text else "no latency samples"


def config_request(disp):
    """A clear CfgRd0 or CfgWr0 that the configuration space serves. Its
    completion never makes the function busy (section 6.2)."""
    return disp.action == "cfg" and tlps.kind(disp.tlp) in hold.CONFIG_REQUESTS


def is_message(header):
    """Message of any routing (Type 10rrr)."""
    return bytes(header)[0] & 0x18 == 0x10
