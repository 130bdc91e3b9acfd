# ============================================================================
# bridge.py : text commands from the testbench to the model
# ============================================================================
import copy
import traceback

from . import aer
from .host import Environment
from .params import Params

env = None


def _int(text):
    return int(text, 0)


def _send(data, waiting=()):
    env.msix_stamp(("model",))
    events = env.ep.events
    mark = len(events)
    ident, credits = env.submit(data, waiting)
    env.sent[ident]["events"] = (events, mark, len(events))
    env.msix_stamp(("link", ident))
    return "%d %d %d %d %d %s" % (ident, credits["ph"], credits["pd"], credits["nph"],
                                  credits["npd"], bytes(data).hex())


def _opts(args):
    """Options as name=value, or a bare name that stands for name=1."""
    return dict((arg.split("=", 1) + ["1"])[:2] for arg in args)


def _prot(text, f):
    if text == "c":
        return None
    if text == "o":
        return env.ep.stream_of[f]
    return _int(text)


def _payload(nbytes):
    return bytes(env.rng.getrandbits(8) for _ in range(nbytes))


def _init(args):
    global env
    env = Environment(Params(args[0]), _int(args[1]))
    return "ok"


def _mem_wr(args):
    f, offset, nbytes = _int(args[0]), _int(args[1]), _int(args[2])
    prot = _prot(args[3], f)
    opts = _opts(args[4:])
    kw = {}
    for name in ("fbe", "lbe", "key_set", "counter", "discard", "address", "requester"):
        if name in opts:
            kw[name] = _int(opts[name])
    if "bad_tag" in opts:
        kw["bad_tag"] = True
    if "poison" in opts:
        kw["poison"] = True
    data = bytes.fromhex(opts["data"]) if "data" in opts else _payload(nbytes)
    return _send(env.mem_write(f, offset, data, prot, **kw))


def _mem_rd(args):
    f, offset, nbytes = _int(args[0]), _int(args[1]), _int(args[2])
    opts = _opts(args[4:])
    kw = {}
    for name in ("key_set", "address", "fbe"):
        if name in opts:
            kw[name] = _int(opts[name])
    if "poison" in opts:
        kw["poison"] = True
    return _send(env.mem_read(f, offset, nbytes, _prot(args[3], f), **kw))


def _cpl_pop(args):
    data = env.host_cpl_pop()
    return "none" if data is None else _send(data)


def _mmio_w(args):
    func, addr, length, size, burst, first = (_int(a) for a in args[:6])
    words = args[6:]
    beats = [(int(words[i], 16), int(words[i + 1], 16)) for i in range(0, len(words), 2)]
    started = env.mmio_write(func, addr, length, size, burst, beats, first)
    return {2: "slverr", 3: "decerr"}.get(env.mmio_write_response(func, started), "ok")


def _mmio_b_plan(args):
    """B responses of the next MMIO writes in AXI order: 0 OKAY, 2 SLVERR,
    3 DECERR."""
    env.mmio_b_plan = [_int(a) for a in args]
    return "ok"


def _mmio_ar(args):
    func, addr, length, size, burst, first = (_int(a) for a in args[:6])
    beats = env.mmio_read(func, addr, length, size, burst, first)
    return " ".join("%016x" % b for b in beats)


def _mmio_r_error(args):
    func, addr, resp = (_int(a) for a in args[:3])
    return "ok" if env.mmio_read_error(func, addr, resp) else "error"


def _dma_wr(args):
    ident, func, addr, beats = (_int(a) for a in args[:4])
    size = _int(args[4]) if len(args) > 4 else None
    burst = _int(args[5]) if len(args) > 5 else 1
    data, resp = env.dma_write(ident, func, addr, beats, size, burst)
    return "%d %s" % (0 if resp is None else resp, data.hex())


def _dma_rd(args):
    ident, func, addr, beats = (_int(a) for a in args[:4])
    size = _int(args[4]) if len(args) > 4 else None
    burst = _int(args[5]) if len(args) > 5 else 1
    return "%d" % env.dma_read(ident, func, addr, beats, size, burst)


def _key(args):
    direction, s, sub, key_set = (_int(a) for a in args[:4])
    counter = _int(args[4]) if len(args) > 4 else None
    key, counter = env.make_key(direction, s, sub, key_set, counter)
    return "%s %016x" % (key.hex(), counter)


def _key_loaded(args):
    _zeroized()
    env.key_loaded(*(_int(a) for a in args[:4]))
    return "ok"


def _zeroized(args=()):
    """A ZEROIZE issued earlier has ended, so the zeroization has started."""
    if env.ep.zeroize_pending:
        env.ep.zeroize()
    return "ok"


def _cmd(args):
    op, f, s, k = (_int(a) for a in args[:4])
    busy = len(args) > 4 and args[4] == "busy"
    if busy and op in (1, 9):
        env.cmd_status = 1
        return "1"
    _zeroized()
    before = list(env.ep.state)
    old_set = env.ep.tx_set[s] if s < env.p.stream_n else 0
    # STREAM_OFF ends the bindings in the design a few cycles after the model
    env.binding_flux = {}
    if op == 9 and s < env.p.stream_n:
        env.binding_flux = {g: s for g in range(env.p.func_n)
                            if env.ep.bound[g] and env.ep.stream_of[g] == s}
    status = env.ep.command(op, f, s, k, defer=True)
    env.cmd_status = status
    if env.ep.wait_cmd is not None:
        env.waiting.add(f)
        env.wait_started(f)
        env.race_open(op, f)
    env.ep.msix_service()
    # The fence is up when the command ends, and cmd_end starts its 8 cycles
    env.cmd_fenced = []
    for g in range(env.p.func_n):
        if before[g] != 3 and env.ep.state[g] == 3:
            env.function_fenced(g)
            env.fence_cycle[g] = 1 << 62
            env.cmd_fenced.append(g)
    # STOP, and UNLOCK from CONFIG_LOCKED, raise the fence while queued TLPs drain
    if op in (4, 5) and status == 0 and before[f] in (1, 2):
        env.function_fenced(f)
    if op == 10 and status == 0:
        env.keyset_issued(s, old_set, k)
    if op == 9 and status == 0:
        env.stream_cleared(s)
    # Counters stay until new keys are loaded, because every TLP after the
    # zeroization fails on its key before its counter is checked
    if op == 11 and status == 0:
        for stream in range(env.p.stream_n):
            env.keys_lost(stream)
    return "%d" % status


def _cmd_done(args):
    """CMD_STATUS busy has fallen, with the status it shows when one is given:
    a waiting command takes effect. Returns the status that the command must
    end with."""
    return "%d" % env.command_done(_int(args[0]) if args else None)


def _cmd_end(args):
    """The last command has ended, so the fences it raised are up."""
    for g in env.cmd_fenced:
        env.fence_cycle[g] = env.now + 8
    env.cmd_fenced = []
    return "ok"


def _cpl_take(args):
    """Next completion of the oldest waiting read, sent as asked."""
    opts = _opts(args)
    tag, item = env.host_cpl_next(_int(opts["func"]) if "func" in opts else None)
    if "again" in opts:
        tag = None
    elif tag is None:
        return "none"
    stream = _int(opts["stream"]) if "stream" in opts else None
    data = env.host_cpl_take(tag, bad_tag="bad_tag" in opts, stream=stream,
                             clear="clear" in opts, garbage="garbage" in opts,
                             status=_int(opts["status"]) if "status" in opts else None,
                             poison="poison" in opts, copy="copy" in opts,
                             count_off=_int(opts.get("count_off", "0")),
                             lower_off=_int(opts.get("lower_off", "0")))
    return _send(data)


def _tags_seen(args):
    """Read tags seen on MRds since the last 'tags_seen clear'."""
    if args and args[0] == "clear":
        env.tags_seen = set()
    return "%d" % len(getattr(env, "tags_seen", ()))


def _cfg_expect(args):
    f, reg = _int(args[0]), _int(args[1])
    value, mask = env.ep.cfg.read(f, reg, env.ep.if_info(f))
    return "%08x %08x" % (value, mask)


def _set(args):
    name, value = args[0], _int(args[1])
    if name == "latency_check":
        env.latency_check = bool(value)
    elif name == "quiet":
        env.quiet = bool(value)
    elif name == "host_set":
        env.host_set[value >> 8] = value & 1
    elif name == "bus":
        env.bus = value
    elif name == "rcb":
        env.force_rcb = value
    elif name == "release_all":
        env.release_all = bool(value)
    elif name == "cpl_tail":
        env.cpl_tail = value
    elif name == "mmio_slverr":
        env.mmio_slverr = value
    elif name == "waiting":
        if value & 0x100:
            env.waiting.add(value & 0xFF)
        else:
            env.waiting.discard(value & 0xFF)
    return "ok"


def _cpl_cuts(args):
    """Byte offsets within each later MRd at which its completions end."""
    env.cpl_cuts = sorted(_int(a) for a in args)
    return "ok"


def _link_reset(args):
    env.link_reset_at = env.now
    env.tx_keys_reset()
    env.link_reset_cut()
    aer.link_reset_settle(env)
    env.mmio_responses_lost()
    env.ep.link_reset()
    for s in range(env.p.stream_n):
        env.stream_cleared(s)
    env.link_reset_flush()
    return "ok"


def _reset(args):
    env.link_reset_cut(full=True)
    env.ep.reset()
    for s in range(env.p.stream_n):
        env.stream_cleared(s)
    env.link_reset_flush(full=True)
    return "ok"


def _purge(args):
    f = _int(args[0])
    # A dropped posted write of a fenced function counts as finished
    env.mmio_b_done += sum(1 for e in env.mmio_writes if e["func"] == f)
    env.mmio_writes[:] = [e for e in env.mmio_writes if e["func"] != f]
    env.mmio_reads[:] = [e for e in env.mmio_reads if e["func"] != f]
    return "ok"


def _flr_done(args):
    f = _int(args[0])
    env.ep.flr_done(f)
    env.fence_cycle.pop(f, None)
    env.reset_write.pop(f, None)
    env.ep.msix_service()
    return "ok"


def _tx_exhaust(args):
    s = _int(args[0])
    before = list(env.ep.state)
    env.ep.fail_stream(s, 3)
    env.stream_failed(s)
    for g in range(env.p.func_n):
        if before[g] != 3 and env.ep.state[g] == 3:
            env.fence_now(g)
    return "ok"


def _msix(args):
    f, v = _int(args[0]), _int(args[1])
    env.msix_stamp(("model",))
    decision = env.ep.msix_request(f, v)
    env.msix_stamp(("port",))
    return decision


def _msix_free(args):
    """A request of a function whose LOCK, STOP or UNLOCK is running, taken
    where the design may see the state before or after the command. It sends
    under either state, and may be dropped when the command has raised the
    fence. The vector must be enabled and unmasked."""
    f, v = _int(args[0]), _int(args[1])
    ep = env.ep
    if not ep.cfg.exists(f) or v >= ep.cfg.msix[f].vectors:
        return "drop"
    after = copy.deepcopy(ep)
    after.finish_wait()
    addr, data = ep.cfg.msix[f].message(v)
    protections = (ep.protection(f), after.protection(f))
    env.msix_stamp(("model",))
    ep.msix_out.append({"func": f, "vector": v, "addr": addr, "data": data,
                        "protection": protections[0], "protections": protections,
                        "optional": bool(ep.fence[f]), "taken": env.now})
    env.msix_stamp(("port",))
    return "free"


def _msix_free_end(args):
    """The requests of _msix_free that have not left m_tx are dropped, which
    only a fence allows. Returns how many were dropped."""
    f = _int(args[0])
    left = [e for e in env.ep.msix_out if e["func"] == f and "protections" in e]
    for entry in left:
        env.check(entry["optional"], "MSI-X MWr of function %d vector %d taken at cycle %d "
                  "never sent" % (f, entry["vector"], entry["taken"]))
    env.ep.msix_out[:] = [e for e in env.ep.msix_out if not any(e is x for x in left)]
    return "%d" % len(left)


def _doe_fw_rd(args):
    return "%08x" % env.ep.cfg.doe.fw_read(_int(args[0]))


def _doe_fw_wr(args):
    if env.ep.cfg.doe.fw_write(_int(args[0]), _int(args[1])):
        env.ep.msix_request(0, 0)
    return "ok"


def _doe_event(args):
    """IRQ_STATUS bit 8 as the model has it, cleared when asked."""
    doe = env.ep.cfg.doe
    value = int(doe.fw_event)
    if args and args[0] == "clear":
        doe.fw_event = False
    return "%d" % value


def _timeout(args):
    """Every read of a function that the host leaves unanswered times out."""
    f = _int(args[0])
    for tag in list(env.host_cpl):
        queue = env.host_cpl[tag]
        if queue and int(queue[0]["tlp"].requester_id) & 0xFF == f:
            del env.host_cpl[tag]
            entry = env.dma_mrd_by_tag.get(tag)
            # a read that has already failed logs no timeout
            if entry is None or not entry[1].get("failed"):
                env.ep.log_error(f, aer.COMP_TIME, bytes(16))
            if entry is not None:
                entry[1]["failed"] = entry[1]["timed_out"] = True
    return "ok"


def _fail_cycle(args):
    """Cycle of the last beat of the TLP that failed a receive stream."""
    cycle = env.fail_cycle.get(_int(args[0]))
    return "none" if cycle is None else "%d" % cycle


def _irq_events(args):
    """IRQ_STATUS bits 3, 4 and 7 as the model has them, cleared when asked."""
    value = env.ep.irq_events
    if args and args[0] == "clear":
        env.ep.irq_events = 0
    return "%d" % value


def _aer_event(args):
    """IRQ_STATUS bit 9 as the model has it, cleared when asked."""
    value = int(env.ep.aer_event)
    if args and args[0] == "clear":
        env.ep.aer_event = False
    return "%d" % value


# Events of the random test whose outcome the model predicts
RANDOM_KINDS = ("mmio_slverr", "ur_completion", "ca_completion", "rst")


def _keyset_settled(args):
    env.keyset_settled(_int(args[0]))
    return "ok"


def _tx_fail(args):
    env.tx_stream_failed(_int(args[0]), _int(args[1]))
    return "ok"


def _rx_race_lost(args):
    return "%d" % env.rx_key_race_lost(_int(args[0]), [_int(a) for a in args[1:]])


COMMANDS = {
    "fail_cycle": _fail_cycle,
    "random_kinds": lambda a: " ".join(RANDOM_KINDS),
    "keyset_settled": _keyset_settled,
    "tx_fail": _tx_fail,
    "rx_race_lost": _rx_race_lost,
    "aer_event": _aer_event,
    "irq_events": _irq_events,
    "timeout": _timeout,
    "msix": _msix,
    "msix_free": _msix_free,
    "msix_free_end": _msix_free_end,
    "msix_seen": lambda a: "%d" % getattr(env, "msix_seen", 0),
    "messages_seen": lambda a: "%d" % getattr(env, "messages_seen", 0),
    "cpl_bogus": lambda a: _send(env.completion_bogus(_int(a[0]), _int(a[1]))),
    "other": lambda a: _send(env.other_tlp(a[0], _int(a[1]), _prot(a[2], _int(a[1])),
                                           **{k: _int(v) for k, v in _opts(a[3:]).items()})),
    "tags_failed": lambda a: "%d %d %d" % (env.failed_retirements, len(env.failed_retired),
                                           len(env.failed_retired & env.failed_reused)),
    "tags_seen": _tags_seen,
    "tags_out": lambda a: "%d" % len(env.dma_mrd_by_tag),
    "doe_fw_rd": _doe_fw_rd,
    "doe_fw_wr": _doe_fw_wr,
    "doe_event": _doe_event,
    "purge": _purge,
    "flr_done": _flr_done,
    "tx_exhaust": _tx_exhaust,
    "zeroized": _zeroized,
    "cmd_end": _cmd_end,
    "cmd_done": _cmd_done,
    "tx_counts": lambda a: "%d %d" % (env.discards_of.get(_int(a[0]), 0),
                                      env.aborts_of.get(_int(a[0]), 0)),
    "init": _init,
    "cfg_rd": lambda a: _send(env.cfg_read(_int(a[0]), _int(a[1]))),
    "cfg_wr": lambda a: _send(env.cfg_write(_int(a[0]), _int(a[1]), _int(a[2]), _int(a[3]),
                                            _int(a[4]) if len(a) > 4 else None)),
    "cfg_expect": _cfg_expect,
    "last_cpl_data": lambda a: "%08x" % int.from_bytes(bytes(env.last_completion.data[:4]),
                                                      "little"),
    "mem_wr": _mem_wr,
    "mem_rd": _mem_rd,
    "raw": lambda a: _send(bytes.fromhex(a[0])),
    "cpl_pop": _cpl_pop,
    "cpl_take": _cpl_take,
    "cpl_cuts": _cpl_cuts,
    "cpl_count": lambda a: "%d" % sum(len(q) for q in env.host_cpl.values()),
    "rx_done": lambda a: env.rx_done(_int(a[0]), _int(a[1])) or "ok",
    "cpl_stash": lambda a: "%d" % env.stash_completions(_int(a[0])),
    "cpl_stale": lambda a: (lambda d: "none" if d is None else _send(d))(env.stale_pop()),
    "latency_table": lambda a: env.latency_table(),
    "latency_label": lambda a: setattr(env, "latency_label", " ".join(a)) or "ok",
    "tx": lambda a: env.tx_tlp(bytes.fromhex(a[0]), _int(a[1])) or "ok",
    "mmio_w": _mmio_w,
    "mmio_b_plan": _mmio_b_plan,
    "mmio_b": lambda a: env.mmio_b() or "ok",
    "mmio_ar": _mmio_ar,
    "mmio_r_error": _mmio_r_error,
    "dma_wr": _dma_wr,
    "dma_wlast": lambda a: env.dma_wlast(_int(a[0]), _int(a[1])) or "ok",
    "dma_b": lambda a: env.dma_b(_int(a[0]), _int(a[1])) or "ok",
    "dma_rd": _dma_rd,
    "dma_r": lambda a: env.dma_r(_int(a[0]), int(a[1], 16), _int(a[2]), _int(a[3])) or "ok",
    "key": _key,
    "key_loaded": _key_loaded,
    "cmd": _cmd,
    "if_status": lambda a: "%08x %08x" % env.ep.if_status(_int(a[0])),
    "stream_status": lambda a: "%08x" % env.ep.stream_status(_int(a[0])),
    "discard_count": lambda a: "%d" % env.ep.discard_count,
    "owed": lambda a: "%d" % env.owed(_int(a[0])),
    "race_phase": lambda a: env.race_phase(_int(a[0])),
    "chk": lambda a: env.check(a[0] == "1", " ".join(a[1:])) and "ok" or "ok",
    "note": lambda a: env.note(" ".join(a)) or "ok",
    "idle": lambda a: ", ".join(env.idle()) or "idle",
    "result": lambda a: "%d %d" % (env.passed, env.failed),
    "latency": lambda a: env.latency_summary(),
    "set": _set,
    "link_reset": _link_reset,
    "reset": _reset,
    "build_word": lambda a: "%08x" % env.p.build_word,
    "bar": lambda a: "%x" % env.ep.cfg.func_bar(_int(a[0])),
}


# AER readback and scrub events of the random test
COMMANDS.update({name: (lambda handler: lambda a: handler(env, _send, a))(handler)
                 for name, handler in aer.COMMANDS.items()})


def call(line):
    """Entry point of the C bridge: 'cycle verb args...' returns a string."""
    words = line.split()
    try:
        if env is not None:
            env.now = int(words[0])
        return COMMANDS[words[1]](words[2:])
    except Exception:
        traceback.print_exc()
        if env is not None:
            env.failed += 1
        return "error"
