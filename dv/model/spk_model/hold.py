# ============================================================================
# hold.py : requests racing LOCK, STOP and UNLOCK of their function
# ============================================================================
import copy

from . import tlps

WAITING, HELD = "waiting", "held"

# Stream state that the checks of a TLP move whatever its routing
STREAM_FIELDS = frozenset(("rx_next", "discard_count", "active", "failed", "fail_cause", "keys",
                           "retired", "tx_set", "integrity", "zeroize_pending"))

# Integer fields that hold independent flags
FLAG_FIELDS = frozenset(("status", "maybe", "devsta_err", "status_err", "irq_events",
                         "pending"))

# Keys of list entries that other parts of the model add or change later
LATE_KEYS = frozenset(("optional", "since", "polls"))

CONFIG_REQUESTS = ("cfgrd", "cfgwr")
MEMORY_REQUESTS = ("mwr", "mrd")


class Conflict(Exception):
    """A change to take back has been changed again since."""


# ----------------------------------------------------------------------------
# Taking back one decision
# ----------------------------------------------------------------------------
def same(a, b):
    if type(a) is not type(b):
        return False
    if isinstance(a, (list, tuple)):
        return len(a) == len(b) and all(same(x, y) for x, y in zip(a, b))
    if isinstance(a, dict):
        return a.keys() == b.keys() and all(same(a[k], b[k]) for k in a)
    if hasattr(a, "__dict__"):
        return same(vars(a), vars(b))
    return a == b


def undo(live, before, after):
    """Takes back in the endpoint live what changed from before to after.
    Stream state stays, and so does every change made since by anything else."""
    for key, old in vars(before).items():
        if key not in STREAM_FIELDS:
            setattr(live, key, _undo(getattr(live, key), old, getattr(after, key), key))


def _undo(live, old, new, name):
    if same(old, new) or same(live, old):
        return live
    kinds = {type(live), type(old), type(new)}
    if len(kinds) == 1:
        if (isinstance(old, int) and not isinstance(old, bool)
                and name.rsplit(".", 1)[-1] in FLAG_FIELDS):
            changed = old ^ new
            if (live ^ new) & changed:
                raise Conflict(name)
            return live ^ changed
        if isinstance(old, list):
            return _undo_list(live, old, new, name)
        if isinstance(old, dict):
            for key in set(old) | set(new):
                if key not in new:
                    if key in live:
                        raise Conflict("%s[%r]" % (name, key))
                    live[key] = copy.deepcopy(old[key])
                elif key not in old:
                    if key not in live or not same(live[key], new[key]):
                        raise Conflict("%s[%r]" % (name, key))
                    del live[key]
                elif key in live:
                    live[key] = _undo(live[key], old[key], new[key], "%s[%r]" % (name, key))
                else:
                    raise Conflict("%s[%r]" % (name, key))
            return live
        if isinstance(old, set):
            added, removed = new - old, old - new
            if not added <= live or removed & live:
                raise Conflict(name)
            live -= added
            live |= removed
            return live
        if hasattr(old, "__dict__"):
            for key, value in vars(old).items():
                setattr(live, key, _undo(getattr(live, key), value, getattr(new, key),
                                         name + "." + key))
            return live
    if same(live, new):
        return copy.deepcopy(old)
    raise Conflict(name)


def _entry_matches(live, entry):
    if isinstance(entry, dict) and isinstance(live, dict):
        return all(key in live and same(live[key], value) for key, value in entry.items()
                   if key not in LATE_KEYS)
    return same(live, entry)


def _undo_list(live, old, new, name):
    if len(old) == len(new) == len(live):
        for index, value in enumerate(old):
            live[index] = _undo(live[index], value, new[index], "%s[%d]" % (name, index))
        return live
    if len(new) <= len(old) or not same(new[:len(old)], old):
        raise Conflict(name)
    appended = new[len(old):]
    # Events are never removed, since other records count their positions
    if name == "events":
        if not same(live[len(old):len(new)], appended):
            raise Conflict(name)
        for index in range(len(old), len(new)):
            live[index] = ("undone",) + tuple(live[index])
        return live
    for entry in reversed(appended):
        for index in range(len(live) - 1, -1, -1):
            if _entry_matches(live[index], entry):
                del live[index]
                break
        else:
            raise Conflict(name)
    return live


# ----------------------------------------------------------------------------
# Outcomes of one request
# ----------------------------------------------------------------------------
def outcome(disp, events):
    """What the block does with a request, as far as it can be told apart."""
    cpl = disp.completion
    kind = tlps.kind(disp.tlp)
    return (disp.action,
            None if cpl is None else bytes(tlps.pack(cpl)),
            disp.completion_stream,
            getattr(disp, "mask", None),
            disp.axi_writes, disp.axi_reads,
            disp.reason if kind == "cfgwr" else None,
            [event for event in events if event[0] != "undone"])


class Race:
    """Requests of a function received from the CMD write of its LOCK, STOP or
    UNLOCK to the end of the command. Once the function is quiescent the
    router holds its requests until the command ends, and a held request is
    decided under the state that the command leaves. A request is therefore
    decided either as it arrives, under the state of the wait, or after the
    command, and every request after a held one is held as well.

    The model decides each request as it arrives and keeps what the held
    decision would be. The first observation that only the held decision
    explains takes back the decisions from that request on, ends the command
    there if the testbench has not yet reported its end, and decides those
    requests again under the state that the command leaves."""

    def __init__(self, env, op, f):
        self.env = env
        self.op = op
        self.func = f
        self.records = []
        self.world = None
        self.ended = False
        self.followers = []

    def open(self):
        return not self.ended

    def unresolved(self):
        return [record for record in self.records if record["phase"] is None]

    def snapshot(self):
        return copy.deepcopy(self.env.ep)

    # ------------------------------------------------------------------------
    # Requests as they arrive
    # ------------------------------------------------------------------------
    def racing(self, disp):
        tlp = disp.tlp
        if tlp is None or disp.func != self.func:
            return False
        kind = None if getattr(disp, "raw_header", None) is not None else tlps.kind(tlp)
        if kind is not None and kind not in MEMORY_REQUESTS + CONFIG_REQUESTS:
            return False
        # A configuration read that the configuration space serves is never held
        if kind == "cfgrd" and disp.action == "cfg":
            return False
        # A stream TLP that its checks drop has no routing outcome to hold, and
        # a configuration request skips the checks
        if disp.prefix is not None and kind not in CONFIG_REQUESTS and (
                disp.plaintext is None or disp.counted_discard):
            return False
        return disp.reason not in ("malformed", "malformed prefix", "malformed length")

    def offer(self, ident, data, disp, before, waiting):
        """A request decided as it arrived. before is the endpoint before it."""
        env = self.env
        if not self.racing(disp):
            return
        if self.world is None:
            self.world = copy.deepcopy(before)
            self.world.finish_wait()
        world = self.world
        mark, told = len(world.events), len(world.messages)
        held = world.receive(data, tuple(g for g in waiting if g != self.func), replay=disp)

        # An error message that only the held request sends cannot be told
        # from another of its class, so it may come
        sent = env.ep.messages[len(before.messages):]
        for message in world.messages[told:]:
            if not any(m["func"] == message["func"] and m["fatal"] == message["fatal"]
                       for m in sent):
                env.ep.messages.append(dict(message, optional=True))
        arrived = outcome(disp, env.ep.events[len(before.events):])
        if same(arrived, outcome(held, world.events[mark:])):
            return
        record = {"ident": ident, "data": bytes(data), "arrival": disp, "held": held,
                  "before": before, "after": copy.deepcopy(env.ep), "phase": None,
                  "placeholders": []}
        self.records.append(record)
        env.sent[ident]["race"] = record
        entry = env.pending.get(disp.tlp.tag) if disp.completion is not None else None
        if entry is not None and entry.get("disp") is disp:
            entry["race"] = record
        record["entry"] = entry

        # The held request reaches AXI in link order, so its transfers wait in
        # line as transfers that may not come
        if held.action == "deliver" and tlps.kind(held.tlp) == "mwr":
            for addr, beats in held.axi_writes:
                placeholder = {"func": self.func, "addr": addr, "beats": beats, "ident": ident,
                               "optional": True, "race": record}
                env.mmio_writes.append(placeholder)
                record["placeholders"].append(placeholder)
        elif held.action == "deliver":
            for index, (addr, beats) in enumerate(held.axi_reads):
                placeholder = {"func": self.func, "addr": addr, "beats": beats, "ident": ident,
                               "tag": held.tlp.tag, "index": index,
                               "after_writes": env.posted_delivered, "optional": True,
                               "race": record}
                env.mmio_reads.append(placeholder)
                record["placeholders"].append(placeholder)
        env.note("request %d of function %d races %s, held it would be %s %s"
                 % (ident, self.func, {2: "LOCK", 4: "STOP", 5: "UNLOCK"}[self.op],
                    held.action, held.reason))

    # ------------------------------------------------------------------------
    # Outcomes observed
    # ------------------------------------------------------------------------
    def settle(self, record, phase):
        """record was decided as phase. The requests before a waiting one were
        not held, and those after a held one were held."""
        index = self.records.index(record)
        if phase == WAITING:
            for earlier in self.records[:index + 1]:
                if earlier["phase"] is None:
                    self.keep(earlier)
            return
        self.hold([later for later in self.records[index:] if later["phase"] is None])

    def keep(self, record):
        env = self.env
        record["phase"] = WAITING
        for placeholder in record["placeholders"]:
            for queue in (env.mmio_writes, env.mmio_reads):
                if any(entry is placeholder for entry in queue):
                    queue[:] = [entry for entry in queue if entry is not placeholder]
        record["placeholders"] = []
        if record["entry"] is not None:
            record["entry"].pop("race", None)
        env.note("request %d of function %d was not held" % (record["ident"], self.func))

    def hold(self, records):
        env = self.env
        try:
            for record in reversed(records):
                undo(env.ep, record["before"], record["after"])
        except Conflict as field:
            env.check(False, "request %d of function %d was held, but %s changed after it "
                      "arrived" % (records[0]["ident"], self.func, field))
            for record in records:
                record["phase"] = HELD
            return
        for record in records:
            record["phase"] = HELD
            entry = record["entry"]
            tag = record["arrival"].tlp.tag
            if entry is not None and env.pending.get(tag) is entry:
                del env.pending[tag]
        if not self.ended:
            self.end()
        for record in records:
            env.decide_again(record)
        # A configuration write of the function taken after the command had
        # ended follows the held requests in link order, so it is applied again
        for f, offset, be, value, bus in self.followers:
            env.ep.config_write(f, offset, be, value, bus)
        if not self.unresolved():
            self.followers = []

    def follow(self, disp):
        """A request decided after the command had ended, while requests that
        met the command are still undecided."""
        tlp = disp.tlp
        if (not self.ended or not self.unresolved() or tlp is None or disp.func != self.func
                or disp.action != "cfg" or tlps.kind(tlp) != "cfgwr"):
            return
        self.followers.append((self.func, tlp.address & 0xFFC, tlp.first_be,
                               int.from_bytes(bytes(tlp.data[:4]), "little"),
                               tlp.completer_id.bus))

    def end(self):
        """The command has ended in the design, before the testbench saw it."""
        self.ended = True
        self.env.command_ended(self.op, self.func, self.env.ep.finish_wait())

    def status_seen(self, status):
        """CMD_STATUS showed the command's end with status. A request whose
        decision as it arrived changes that status was held."""
        probe = copy.deepcopy(self.env.ep)
        if probe.finish_wait() in (status, None):
            return
        pending = self.unresolved()
        for index in range(len(pending) - 1, -1, -1):
            probe = copy.deepcopy(self.env.ep)
            try:
                for record in reversed(pending[index:]):
                    undo(probe, record["before"], record["after"])
            except Conflict:
                continue
            if probe.finish_wait() == status:
                self.settle(pending[index], HELD)
                return

    def completion(self, record, fits):
        """A completion of a racing request, judged by fits(expected TLP, mask,
        protections) for each decision."""
        entry = record["entry"]
        arrival = (entry is not None and entry["kind"] == "single"
                   and fits(entry["expect"], entry["mask"], self.env.completion_streams(entry)))
        held = record["held"]
        held_fits = held.completion is not None and fits(held.completion,
                                                         getattr(held, "mask", 0xFFFFFFFF),
                                                         {held.completion_stream})
        if arrival and not held_fits:
            self.settle(record, WAITING)
        elif held_fits and not arrival:
            self.settle(record, HELD)

    def transfer(self, placeholder, taken):
        """An AXI transfer that a held request would make was taken, or passed
        by a later one."""
        record = placeholder["race"]
        if record["phase"] is not None:
            return
        self.settle(record, HELD if taken else WAITING)

    # ------------------------------------------------------------------------
    # Configuration reads behind the requests that met the command
    # ------------------------------------------------------------------------
    def read_candidates(self, data, disp):
        """Completions that a configuration read of the function may get. The
        first is the read as decided. A read is never held, but it queues
        behind a held request and is then served after it, so each way in
        which the undecided requests may have been held gives one more, and a
        read that arrives while the command waits may be served after its end."""
        env = self.env
        pending = self.unresolved()
        waiting = tuple(g for g in env.waiting if g != self.func)
        candidates = [{"first": None, "expect": disp.completion,
                       "mask": getattr(disp, "mask", 0xFFFFFFFF)}]
        for index in range(len(pending) + 1):
            if index == len(pending) and not self.open():
                break
            world = copy.deepcopy(env.ep)
            try:
                for record in reversed(pending[index:]):
                    undo(world, record["before"], record["after"])
            except Conflict:
                continue
            world.finish_wait()
            for record in pending[index:]:
                world.receive(record["data"], waiting, replay=record["arrival"])
            for f, offset, be, value, bus in self.followers:
                world.config_write(f, offset, be, value, bus)
            seen = world.receive(data, waiting)
            if seen.completion is None:
                continue
            first = pending[index] if index < len(pending) else None
            candidates.append({"first": first, "expect": seen.completion,
                               "mask": getattr(seen, "mask", 0xFFFFFFFF),
                               "state": None if first is None else digest(world)})
        return candidates

    def read_seen(self, entry, fitting):
        """The completion of a read with candidates fits those listed. Requests
        ahead of the read were held from the first of a fitting candidate, or
        none was when only candidates without a held request fit."""
        if not fitting:
            return
        candidates = entry["candidates"]
        if all(c["first"] is None for c in fitting):
            if any(c["first"] is not None for c in candidates):
                ahead = [c["first"] for c in candidates
                         if c["first"] is not None and c["first"]["phase"] is None]
                if ahead:
                    self.settle(ahead[-1], WAITING)
            return
        if any(c["first"] is None for c in fitting):
            return
        if not all(same(c["state"], fitting[0]["state"]) for c in fitting):
            return
        first = min((c["first"] for c in fitting), key=self.records.index)
        if first["phase"] is not None:
            return
        index = self.records.index(first)
        earlier = [r for r in self.records[:index] if r["phase"] is None]
        if earlier:
            self.settle(earlier[-1], WAITING)
        self.settle(first, HELD)
        self.env.note("a configuration read of function %d shows request %d held"
                      % (self.func, first["ident"]))


def digest(world):
    """What a later request of any function may see of an endpoint."""
    return (world.state, world.cause, world.fence, world.bound, world.flr_pending, world.cfg)
