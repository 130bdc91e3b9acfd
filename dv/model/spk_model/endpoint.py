# ============================================================================
# endpoint.py : interface states, streams, keys and receive disposition
# ============================================================================
import copy

from . import aer, tlps, wire
from .config import CAUSE_FLR, CAUSE_PF, ERROR, LOCKED, RUN, UNLOCKED, ConfigSpace

OP_NOP, OP_BIND, OP_LOCK, OP_START, OP_STOP, OP_UNLOCK, OP_FAIL = 0, 1, 2, 3, 4, 5, 6
OP_STREAM_ON, OP_STREAM_OFF, OP_KEYSET, OP_ZEROIZE = 8, 9, 10, 11
ST_OK, ST_BAD_STATE, ST_BAD_ARG, ST_BAD_STREAM, ST_KEY_INVALID, ST_BUSY = range(6)

SFAIL_TAG, SFAIL_COUNTER, SFAIL_EXHAUST, SFAIL_INACTIVE, SFAIL_KEY = 1, 2, 3, 4, 5
CAUSE_STREAM, CAUSE_LINK, CAUSE_FW = 3, 4, 6

RX, TX = 0, 1
IRQ_ERROR, IRQ_STREAM_FAIL, IRQ_LINK_RESET = 1 << 3, 1 << 4, 1 << 7
MSIX_ENABLE, MSIX_MASKALL = 0x8000, 0x4000


class Disposition:
    """What the block must do with one received TLP."""

    def __init__(self, tlp=None, prefix=None):
        self.tlp = tlp
        self.prefix = prefix
        self.func = None
        self.action = "drop"          # deliver, ur, drop, cfg, cpl
        self.reason = ""
        self.axi_writes = []          # (addr, beats, [(data bytes, strobe)])
        self.axi_reads = []           # (addr, beats) per 64-byte block
        self.read_blocks = []         # completion plan of a delivered read
        self.completion = None        # expected completion Tlp (UR, cfg)
        self.completion_stream = None
        self.stream_fail = None       # (stream, cause)
        self.counted_discard = False
        self.plaintext = None
        self.raw_status = None        # reserved completion status as received
        self.credits = None           # receive credits when the TLP is not unpacked


class Endpoint:
    def __init__(self, params):
        self.p = params
        self.cfg = ConfigSpace(params)
        n = params.func_n
        self.state = [UNLOCKED] * n
        self.assigned = [False] * n
        self.bound = [False] * n
        self.binding_epoch = [0] * n
        self.stream_of = [0] * n
        self.flr_pending = [False] * n
        self.fence = [False] * n
        self.cause = [0] * n
        self.lockgen = [0] * n
        self.active = [False] * params.stream_n
        self.failed = [False] * params.stream_n
        self.fail_cause = [0] * params.stream_n
        self.tx_set = [0] * params.stream_n
        self.integrity = [0] * params.stream_n
        self.keys = {}
        self.retired = {}
        self.zeroize_pending = False
        self.rx_next = {}
        self.discard_count = 0
        self.events = []
        self.aer_event = False
        self.msg_pending = set()
        self.messages = []
        self.msix_out = []
        self.wait_cmd = None
        self.irq_events = 0

    # ------------------------------------------------------------------------
    # Resets
    # ------------------------------------------------------------------------
    def reset(self):
        lockgen = self.lockgen
        self.__init__(self.p)
        self.lockgen = [0] * len(lockgen)

    def link_reset(self):
        self.irq_events |= IRQ_LINK_RESET
        for f in range(self.p.func_n):
            if self.state[f] in (LOCKED, RUN):
                self.enter_error(f, CAUSE_LINK)
        for s in range(self.p.stream_n):
            self.teardown(s)
        self.cfg.reset_all()
        self.cfg.doe.abort(reset=True)
        self.drop_messages(range(self.p.func_n))

    # ------------------------------------------------------------------------
    # Interface state
    # ------------------------------------------------------------------------
    def enter_error(self, f, cause):
        if self.state[f] == ERROR:
            return
        self.state[f] = ERROR
        self.cause[f] = cause
        self.irq_events |= IRQ_ERROR
        self.fence[f] = True
        self.drop_messages([f])
        self.events.append(("error", f, cause))

    def fail_stream(self, s, cause):
        if not self.active[s] or self.failed[s]:
            return
        self.failed[s] = True
        self.fail_cause[s] = cause
        self.irq_events |= IRQ_STREAM_FAIL
        for f in range(self.p.func_n):
            if self.bound[f] and self.stream_of[f] == s:
                self.enter_error(f, CAUSE_STREAM)

    def protection(self, f):
        """Stream of a function's transmitted TLPs, or None for clear."""
        return self.stream_of[f] if self.bound[f] else None

    def set_bound(self, f, bound):
        """Binding of f taking effect, counted in binding_epoch[f] when it
        changes, so that queued completions can tell that it moved."""
        if self.bound[f] != bound:
            self.binding_epoch[f] += 1
        self.bound[f] = bound

    # ------------------------------------------------------------------------
    # Error logging and messages
    # ------------------------------------------------------------------------
    def log_error(self, f, bit, header=None, ca_sent=False, source=None):
        if f is None or not (f < self.p.func_n and self.cfg.exists(f)):
            f = 0
        record = self.cfg.aer[f]
        fn = self.cfg.funcs[f]
        record.log(bit, header, source)
        fatal = bool(record.sever >> bit & 1)
        fn.devsta_err |= aer.DEVSTA_FED if fatal else aer.DEVSTA_NFED
        if bit == aer.UNSUP:
            fn.devsta_err |= aer.DEVSTA_URD
        if bit == aer.COMP_ABORT and ca_sent:
            fn.status_err |= aer.SIG_TARGET_ABORT
        if bit == aer.POISON:
            fn.status_err |= aer.DETECTED_PARITY
        self.events.append(("aer", f, bit))
        self.aer_event = True
        if record.mask >> bit & 1 or self.fence[f]:
            return
        serr = bool(self.cfg.funcs[0].command & aer.COMMAND_SERR)
        enabled = bool(fn.devctl & (aer.FERE if fatal else aer.NFERE)) or serr
        if bit == aer.UNSUP:
            enabled = enabled and bool(fn.devctl & aer.URRE)
        if not enabled:
            return
        if serr:
            fn.status_err |= aer.SIG_SYSTEM_ERROR
        # The model cannot tell whether the pending message has left already, so
        # a second one of the class may follow
        if (f, fatal) not in self.msg_pending:
            self.msg_pending.add((f, fatal))
            self.messages.append({"func": f, "fatal": fatal, "optional": False})
        else:
            self.messages.append({"func": f, "fatal": fatal, "optional": True})

    def drop_messages(self, funcs):
        """Pending messages cleared. One already queued may still leave."""
        for f in funcs:
            for fatal in (False, True):
                self.msg_pending.discard((f, fatal))
            for entry in self.messages:
                if entry["func"] == f:
                    entry["optional"] = True

    def message_sent(self, fatal):
        """An error message seen at m_tx: the oldest expected one of its class."""
        for optional in (False, True):
            for entry in self.messages:
                if entry["fatal"] == fatal and entry["optional"] == optional:
                    self.messages.remove(entry)
                    self.msg_pending.discard((entry["func"], fatal))
                    return True
        return False

    def target_function(self, tlp):
        """Function that a TLP names: by address, or by requester for a completion."""
        if tlp is None:
            return None
        k = tlps.kind(tlp)
        if k in ("mwr", "mrd"):
            return self.cfg.route_address(tlp.address)
        if k in ("cpl", "cpld"):
            f = int(tlp.requester_id) & 0xFF
            return f if f < self.p.func_n else None
        return None

    # ------------------------------------------------------------------------
    # Interrupt requests
    # ------------------------------------------------------------------------
    def msix_ready(self, f):
        fn = self.cfg.funcs[f]
        return (self.cfg.exists(f) and not self.fence[f] and fn.msix_ctrl & MSIX_ENABLE
                and self.cfg.bus_master(f))

    def msix_request(self, f, v):
        """An s_msix request taken: 'drop', 'pending' or 'send'."""
        if f >= self.p.func_n or not self.cfg.exists(f) or v >= self.cfg.msix[f].vectors:
            return "drop"
        fn = self.cfg.funcs[f]
        if self.fence[f] or not fn.msix_ctrl & MSIX_ENABLE:
            return "drop"
        table = self.cfg.msix[f]
        if (table.pending >> v & 1 or table.masked(v) or fn.msix_ctrl & MSIX_MASKALL
                or not self.cfg.bus_master(f)):
            table.pending |= 1 << v
            return "pending"
        self.msix_send(f, v)
        return "send"

    def msix_send(self, f, v):
        addr, data = self.cfg.msix[f].message(v)
        self.msix_out.append({"func": f, "vector": v, "addr": addr, "data": data,
                              "protection": self.protection(f), "optional": False})
        self.events.append(("msix", f, v))

    def msix_service(self):
        """Pending vectors whose function and vector are now unmasked are sent."""
        while self.cfg.doe_requests:
            self.cfg.doe_requests -= 1
            self.msix_request(0, 0)
        for f in range(self.p.func_n):
            table = self.cfg.msix[f]
            if not table.pending or not self.msix_ready(f):
                continue
            if self.cfg.funcs[f].msix_ctrl & MSIX_MASKALL:
                continue
            for v in range(table.vectors):
                if table.pending >> v & 1 and not table.masked(v):
                    table.pending &= ~(1 << v)
                    self.msix_send(f, v)

    def if_info(self, f):
        return (self.state[f], int(self.bound[f]), self.stream_of[f], self.lockgen[f])

    def if_status(self, f):
        """IF_STATUS fields that do not depend on timing, and their mask."""
        value = (self.state[f] | int(self.bound[f]) << 2 | int(self.fence[f]) << 3
                 | ((self.stream_of[f] if self.bound[f] else 0) << 8)
                 | (self.cause[f] if self.state[f] == ERROR else 0) << 16)
        # the stream field is left unchecked while the function is unbound
        mask = 0x3 | 0x4 | 0x8 | (0xF00 if self.bound[f] else 0) | 0x70000
        return value, mask

    def stream_status(self, s):
        value = int(self.active[s]) | int(self.failed[s]) << 1 | self.fail_cause[s] << 2
        value |= self.tx_set[s] << 5
        for sub in range(3):
            for ks in range(2):
                bit = 2 * sub + ks
                if (RX, s, sub, ks) in self.keys:
                    value |= 1 << (8 + bit)
                if (TX, s, sub, ks) in self.keys:
                    value |= 1 << (16 + bit)
        return value

    # ------------------------------------------------------------------------
    # Keys
    # ------------------------------------------------------------------------
    def key_load(self, direction, s, sub, key_set, key, counter):
        if s >= self.p.stream_n or sub == 3:
            return False
        self.keys[(direction, s, sub, key_set)] = (bytes(key), counter)
        if direction == TX:
            self.retired.pop((s, sub, key_set), None)
        if direction == RX:
            self.rx_next[(s, sub, key_set)] = counter
        self.events.append(("key", direction, s, sub, key_set, counter))
        return True

    def key(self, direction, s, sub, key_set):
        entry = self.keys.get((direction, s, sub, key_set))
        return entry[0] if entry else None

    def zeroize_stream(self, s):
        for direction in (RX, TX):
            for sub in range(3):
                for ks in range(2):
                    self.keys.pop((direction, s, sub, ks), None)
                    self.rx_next.pop((s, sub, ks), None)

    def zeroize(self):
        """ZEROIZE has reached the design. Transmit keys stay readable for the
        TLPs that entered the GCM datapath before the zeroization started."""
        self.zeroize_pending = False
        for (direction, s, sub, ks), (key, _) in self.keys.items():
            if direction == TX:
                self.retired[(s, sub, ks)] = key
        self.keys.clear()
        self.rx_next.clear()

    def end_vf_assignments(self):
        """A PF reset or a VF Enable clear ends the stream of every VF. The VFs in
        ERROR keep ERROR and their fences."""
        for g in range(1, self.p.func_n):
            self.assigned[g] = False
            self.set_bound(g, False)

    def teardown(self, s):
        for f in range(self.p.func_n):
            if self.assigned[f] and self.stream_of[f] == s:
                self.assigned[f] = False
                self.set_bound(f, False)
        # TLPs sealed before the teardown still leave with the old keys and the
        # old mode, so integrity[s] is kept until the next STREAM_ON
        for (direction, t, sub, ks), (key, _) in self.keys.items():
            if direction == TX and t == s:
                self.retired[(s, sub, ks)] = key
        self.active[s] = False
        self.failed[s] = False
        self.fail_cause[s] = 0
        self.tx_set[s] = 0
        self.zeroize_stream(s)
        self.events.append(("teardown", s))

    # ------------------------------------------------------------------------
    # Commands, assuming that a waiting command finds its function quiescent
    # ------------------------------------------------------------------------
    def command(self, op, f, s, key_set, defer=False, integrity=0):
        """Status of a command. With defer, LOCK, STOP and UNLOCK take effect
        only at finish_wait(), when the design ends their wait. integrity
        activates a stream integrity-only with STREAM_ON."""
        n, sn = self.p.func_n, self.p.stream_n
        if op in (7, 12, 13, 14, 15):
            return ST_BAD_ARG
        if op in (OP_BIND, OP_LOCK, OP_START, OP_STOP, OP_UNLOCK, OP_FAIL) and f >= n:
            return ST_BAD_ARG
        if op in (OP_BIND, OP_STREAM_ON, OP_STREAM_OFF, OP_KEYSET) and s >= sn:
            return ST_BAD_ARG
        if op == OP_NOP:
            return ST_OK
        if op == OP_BIND:
            if self.state[f] != UNLOCKED or self.assigned[f] or self.fence[f]:
                return ST_BAD_STATE
            if not self.active[s] or self.failed[s]:
                return ST_BAD_STREAM
            self.assigned[f], self.stream_of[f] = True, s
            return ST_OK
        if op == OP_LOCK:
            if self.state[f] != UNLOCKED or not self.assigned[f] or self.fence[f]:
                return ST_BAD_STATE
            if f != 0 and self.flr_pending[0]:
                return ST_BAD_STATE
            if self.failed[self.stream_of[f]]:
                return ST_BAD_STREAM
            return self.start_wait(op, f, defer)
        if op == OP_START:
            if self.state[f] != LOCKED:
                return ST_BAD_STATE
            self.state[f] = RUN
            return ST_OK
        if op in (OP_STOP, OP_UNLOCK):
            if self.state[f] not in ((RUN, LOCKED) if op == OP_STOP else (LOCKED, ERROR)):
                return ST_BAD_STATE
            # STOP, and UNLOCK from CONFIG_LOCKED, fence the function while it drains
            if self.state[f] != ERROR:
                self.fence[f] = True
            return self.start_wait(op, f, defer)
        if op == OP_FAIL:
            if not self.bound[f] and self.state[f] != ERROR:
                return ST_BAD_STATE
            self.enter_error(f, CAUSE_FW)
            return ST_OK
        if op == OP_STREAM_ON:
            if self.active[s]:
                return ST_BAD_STATE
            for direction in (RX, TX):
                for sub in range(3):
                    if (direction, s, sub, 0) not in self.keys:
                        return ST_KEY_INVALID
            self.active[s], self.failed[s], self.tx_set[s] = True, False, 0
            self.integrity[s] = int(bool(integrity))
            return ST_OK
        if op == OP_STREAM_OFF:
            for g in range(n):
                if self.assigned[g] and self.stream_of[g] == s and self.state[g] in (LOCKED, RUN):
                    return ST_BAD_STATE
            self.teardown(s)
            return ST_OK
        if op == OP_KEYSET:
            if not self.active[s] or self.failed[s]:
                return ST_BAD_STREAM
            for sub in range(3):
                if (TX, s, sub, key_set) not in self.keys:
                    return ST_KEY_INVALID
            self.tx_set[s] = key_set
            return ST_OK
        if op == OP_ZEROIZE:
            # applied by zeroize() once the command has reached the design
            self.zeroize_pending = True
            return ST_OK
        return ST_BAD_ARG

    def start_wait(self, op, f, defer):
        self.wait_cmd = (op, f, self.state[f])
        if defer:
            return ST_OK
        return self.finish_wait()

    def protection_after_wait(self, f):
        """Protection of f once its waiting LOCK, STOP or UNLOCK has ended."""
        if self.wait_cmd is None or self.wait_cmd[1] != f:
            return self.protection(f)
        if self.wait_cmd[0] == OP_LOCK:
            return self.stream_of[f] if self.assigned[f] else None
        return None

    def finish_wait(self):
        """The waiting command has ended. ERROR or a function-level reset during
        its wait ends it with BAD_STATE and changes nothing more."""
        if self.wait_cmd is None:
            return None
        op, f, before = self.wait_cmd
        self.wait_cmd = None
        if op == OP_LOCK:
            if self.state[f] != UNLOCKED or self.fence[f] or not self.assigned[f]:
                return ST_BAD_STATE
            self.state[f] = LOCKED
            self.set_bound(f, True)
            self.lockgen[f] += 1
            return ST_OK
        if before != ERROR and (self.state[f] == ERROR or self.flr_pending[f]):
            return ST_BAD_STATE
        self.unbind_unlock(f)
        return ST_OK

    def flr_done(self, f):
        """A function-level reset has finished: registers to reset values."""
        self.flr_pending[f] = False
        self.fence[f] = False
        self.assigned[f] = False
        self.set_bound(f, False)
        self.reset_registers(f)

    def reset_registers(self, f):
        self.cfg.funcs[f].reset()
        if f == 0:
            # Clearing VF Enable sends the locked VFs to ERROR first
            for g in range(1, self.p.func_n):
                if self.state[g] in (LOCKED, RUN):
                    self.enter_error(g, CAUSE_PF)
            self.end_vf_assignments()
            self.cfg.reset_sriov()
            for g in range(1, self.p.func_n):
                self.cfg.funcs[g].reset()

    def unbind_unlock(self, f):
        self.state[f] = UNLOCKED
        self.assigned[f] = False
        self.set_bound(f, False)
        self.fence[f] = False
        self.cause[f] = 0

    # ------------------------------------------------------------------------
    # Configuration writes with the write filter
    # ------------------------------------------------------------------------
    def config_write(self, f, offset, be, data, bus):
        outcome = self.config_write_filtered(f, offset, be, data, bus)
        self.msix_service()
        return outcome

    def config_write_filtered(self, f, offset, be, data, bus):
        locked = [st in (LOCKED, RUN, ERROR) for st in self.state]
        live = [st in (LOCKED, RUN) for st in self.state]
        if bus != self.cfg.bus and any(locked):
            for g in range(self.p.func_n):
                if live[g]:
                    self.enter_error(g, 1)
            return "error"
        self.cfg.bus = bus
        if f == 0 and offset >= 0x100 and self.cfg.governing_change(offset, be, data):
            vfs_locked = any(locked[1:])
            if vfs_locked:
                for g in range(1, self.p.func_n):
                    if live[g]:
                        self.enter_error(g, 5)
                if live[0]:
                    self.enter_error(0, 1)
                return "error"
            if locked[0]:
                if live[0]:
                    self.enter_error(0, 1)
                return "error"
            vf_enabled = self.cfg.sriov_ctrl & 1
            self.cfg.apply(f, offset, be, data)
            if vf_enabled and not self.cfg.sriov_ctrl & 1:
                self.end_vf_assignments()
                for g in range(1, self.p.func_n):
                    self.cfg.funcs[g].reset()
            return "allow"
        if not locked[f]:
            if offset == 0x48 and be & 2 and data & 0x8000:
                self.events.append(("flr", f))
                self.fence[f] = True
                self.flr_pending[f] = True
                self.drop_messages([f])
                if f == 0:
                    self.cfg.doe.abort(reset=True)
                if f == 0:
                    for g in range(1, self.p.func_n):
                        if live[g]:
                            self.enter_error(g, 5)
            self.cfg.apply(f, offset, be, data)
            return "allow"
        cause = self.cfg.error_change(f, offset, be, data)
        if cause == CAUSE_FLR and self.state[f] == ERROR:
            # Registers only: ERROR, the fence and the binding stay
            self.reset_registers(f)
            return "flr in error"
        if cause:
            if self.state[f] != ERROR:
                self.enter_error(f, cause)
            if f == 0 and cause == 2:
                for g in range(1, self.p.func_n):
                    if live[g]:
                        self.enter_error(g, 5)
            return "error"
        self.cfg.apply_allowed(f, offset, be, data)
        return "filter"

    # ------------------------------------------------------------------------
    # Receive disposition
    # ------------------------------------------------------------------------
    def receive(self, wire_bytes, waiting=(), lookup=None, replay=None):
        """Disposition of one received TLP. lookup is the router's tag lookup of
        a completion, which reports its routing errors ahead of the stream checks.
        replay is an earlier disposition of the same TLP, whose stream checks
        stand, so that the TLP is routed again without moving a counter."""
        data = bytes(wire_bytes)
        prefix = wire.parse_prefix(data)
        if prefix is None and data[0] >> 5 == 4:
            result = Disposition()
            result.reason = "malformed prefix"
            self.log_error(0, aer.MALF)
            return result
        if prefix is not None:
            fields, header, text, tag = wire.split(data)
        else:
            header, text = data[:4 * wire.header_dw(data)], data[4 * wire.header_dw(data):]
        if tlps.other_class(header):
            return self.receive_other(data, header, text, prefix, replay)

        # A reserved completion status is unpacked as UR, which is how it is handled
        raw_status = None
        if header[0] & 0x1F == 0x0A and header[6] >> 5 not in tlps.CPL_STATUSES:
            raw_status = header[6] >> 5
            header = tlps.with_status(header, 0, tlps.CPL_UR)
        tlp = tlps.unpack(header, text)
        result = Disposition(tlp, prefix)
        result.raw_status = raw_status
        k = tlps.kind(tlp)

        if prefix is not None:
            if prefix["reserved"] or prefix["sub"] == 3 or (
                    k not in ("cfgrd", "cfgwr") and prefix["sub"] != tlps.sub_stream(tlp)):
                result.reason = "malformed prefix"
                self.log_error(0, aer.MALF)
                return result

        # configuration requests
        if k in ("cfgrd", "cfgwr"):
            return self.receive_config(tlp, prefix, result)

        # The router reports a stream request's routing error before its stream checks
        routing_logged = False
        if prefix is not None and k in ("mwr", "mrd") and not malformed_memory(tlp):
            f = self.cfg.route_address(tlp.address)
            reject = self.routing_reject(tlp, f, prefix["stream"], waiting)
            if reject:
                self.log_error(f, aer.MALF if reject == "malformed mps" else aer.UNSUP,
                               tlps.header_bytes(tlp))
                routing_logged = True

        if prefix is not None and k in ("cpl", "cpld") and lookup is not None:
            result.lookup = lookup(result)

        # stream checks
        if prefix is not None:
            if replay is not None:
                result.plaintext = replay.plaintext
            elif not self.stream_checks(data, prefix, result):
                return result
            tlp = tlps.unpack(header, result.plaintext)
            result.tlp = tlp
            if prefix["discard"]:
                self.discard_count += 1
                result.counted_discard = True
                result.reason = "discard"
                return result
        protection = prefix["stream"] if prefix else None

        if k in ("mwr", "mrd"):
            if malformed_memory(tlp):
                result.reason = "malformed"
                self.log_error(0, aer.MALF, tlps.header_bytes(tlp))
                return result
            return self.receive_memory(tlp, protection, result, waiting, routing_logged)
        if k in ("cpl", "cpld"):
            result.action = "cpl"
            result.protection = protection
            return result
        result.reason = "other type"
        return result

    def stream_checks(self, data, prefix, result, header=None, target=None):
        s, sub, ks = prefix["stream"], prefix["sub"], prefix["key_set"]
        if header is None:
            header = logged_header(result)
            target = self.target_function(result.tlp)
        if s >= self.p.stream_n or not self.active[s]:
            result.reason = "inactive stream"
            self.log_error(target, aer.IDE, header)
            return False
        if self.failed[s]:
            result.reason = "failed stream"
            return False
        key = self.key(RX, s, sub, ks)
        if key is None:
            result.reason = "invalid key"
            result.stream_fail = (s, SFAIL_KEY)
            self.log_error(target, aer.IDE, header)
            self.fail_stream(s, SFAIL_KEY)
            return False
        expected = self.rx_next.get((s, sub, ks))
        if expected is None or expected == "exhausted":
            result.reason = "exhausted"
            result.stream_fail = (s, SFAIL_EXHAUST)
            self.log_error(target, aer.IDE, header)
            self.fail_stream(s, SFAIL_EXHAUST)
            return False
        if prefix["counter"] != expected:
            result.reason = "counter mismatch"
            result.stream_fail = (s, SFAIL_COUNTER)
            self.log_error(target, aer.IDE, header)
            self.fail_stream(s, SFAIL_COUNTER)
            return False
        self.rx_next[(s, sub, ks)] = "exhausted" if expected == wire.CTR_MAX else expected + 1
        _, _, plain = wire.open_tlp(key, data, self.integrity[s])
        if plain is None:
            result.reason = "tag failure"
            result.stream_fail = (s, SFAIL_TAG)
            self.log_error(target, aer.IDE, header)
            self.fail_stream(s, SFAIL_TAG)
            return False
        result.plaintext = plain
        return True

    def receive_other(self, data, header, text, prefix, replay=None):
        """Messages, I/O, locked and atomic requests, and CplLk. They take no
        routing by interface state, and the router reports them at once."""
        cls = tlps.other_class(header)
        tlp = None if cls in ("msg", "vendor1") else tlps.unpack(header, text)
        result = Disposition(tlp, prefix)
        result.raw_header = bytes(header)
        result.credits = tlps.raw_credits(header)
        result.reason = cls
        if prefix is not None and (prefix["reserved"] or prefix["sub"] == 3
                                   or prefix["sub"] != tlps.raw_sub_stream(header)):
            result.reason = "malformed prefix"
            self.log_error(0, aer.MALF)
            return result

        # function named by the requester ID, or by the address
        if cls == "cpllk":
            f = int(tlp.requester_id) & 0xFF
            target = f if f < self.p.func_n else None
        elif tlp is not None:
            target = self.cfg.route_address(tlp.address)
        else:
            target = None
        poisoned = bool(header[2] & 0x40)
        if cls == "cpllk":
            self.log_error(target, aer.UNX_COMP, header)
        elif cls != "vendor1" and not poisoned:
            self.log_error(target, aer.UNSUP, header)

        if prefix is not None:
            if replay is not None:
                result.plaintext = replay.plaintext
            elif not self.stream_checks(data, prefix, result, header, target):
                return result
            if prefix["discard"]:
                self.discard_count += 1
                result.counted_discard = True
                result.reason = "discard"
                return result
        if poisoned and cls not in ("cpllk", "vendor1"):
            self.log_error(target, aer.POISON, header)
        if cls not in ("io", "locked", "atomic"):
            return result

        # UR without data. Only a locked read is a memory read for its fields.
        result.action = "ur"
        result.func = target
        completer = self.cfg.rid(target if target is not None else 0)
        if cls == "locked":
            count, lower = tlp.get_be_byte_count() or 1, first_byte_lower(tlp)
        else:
            count, lower = 4, 0
        result.completion = tlps.completion(completer, tlp.requester_id, tlp.tag, tlps.CPL_UR,
                                            count, lower, attr=tlp.attr, tc=tlp.tc)
        result.completion_stream = self.protection(target) if target is not None else None
        return result

    def receive_config(self, tlp, prefix, result):
        f = tlp.completer_id.function | tlp.completer_id.device << 3
        bus = tlp.completer_id.bus
        result.func = f if f < self.p.func_n else None
        completer = self.cfg.rid(f if f < self.p.func_n else 0)
        if prefix is not None or not (f < self.p.func_n and self.cfg.exists(f)):
            if tlps.kind(tlp) == "cfgwr" and prefix is None:
                self.capture_bus_only(bus)
                completer = self.cfg.rid(f if f < self.p.func_n else 0)
            result.action = "ur"
            result.reason = "cfg unsupported"
            self.log_error(result.func, aer.UNSUP, tlps.header_bytes(tlp))
            if result.func is not None:
                result.completion_stream = self.protection(f)
            result.completion = tlps.completion(completer if result.func is not None
                                                else self.cfg.rid(0),
                                                tlp.requester_id, tlp.tag, tlps.CPL_UR, 4, 0,
                                                attr=tlp.attr, tc=tlp.tc)
            return result
        result.action = "cfg"
        if tlps.kind(tlp) == "cfgwr":
            value = int.from_bytes(bytes(tlp.data[:4]), "little")
            result.reason = self.config_write(f, tlp.address & 0xFFC, tlp.first_be, value, bus)
            result.completion = tlps.completion(self.cfg.rid(f), tlp.requester_id, tlp.tag,
                                                tlps.CPL_SC, 4, 0, attr=tlp.attr, tc=tlp.tc)
            result.completion_stream = self.protection(f)
        else:
            value, mask = self.cfg.read(f, tlp.address & 0xFFC, self.if_info(f))
            result.completion = tlps.completion(self.cfg.rid(f), tlp.requester_id, tlp.tag,
                                                tlps.CPL_SC, 4, 0, value.to_bytes(4, "little"),
                                                attr=tlp.attr, tc=tlp.tc)
            result.completion_stream = self.protection(f)
            result.mask = mask
        return result

    def capture_bus_only(self, bus):
        if not any(st in (LOCKED, RUN, ERROR) for st in self.state):
            self.cfg.bus = bus

    def routing_reject(self, tlp, f, protection, waiting):
        """Why the router rejects a memory request, or None."""
        posted = tlps.kind(tlp) == "mwr"
        if f is None:
            return "no function"
        st = self.state[f]
        if self.fence[f] or f in waiting:
            return "fenced or waiting"
        if st == UNLOCKED and protection is not None:
            return "stream to unlocked"
        if st == LOCKED or st == ERROR:
            return "locked or error"
        if st == RUN and protection != self.stream_of[f]:
            return "run needs own stream"
        if posted and tlp.length * 4 > self.cfg.mps(f):
            return "malformed mps"
        return None

    def receive_memory(self, tlp, protection, result, waiting, routing_logged=False):
        posted = tlps.kind(tlp) == "mwr"
        addr = tlp.address
        f = self.cfg.route_address(addr)
        result.func = f
        reject = None
        header = tlps.header_bytes(tlp)
        # A poisoned request logs as poisoned only, although a read still gets UR
        if tlp.ep:
            self.log_error(f, aer.POISON, header)
        if tlp.ep and posted:
            result.reason = "poisoned"
            return result
        if tlp.ep:
            reject = "poisoned"
        else:
            reject = self.routing_reject(tlp, f, protection, waiting)
        if reject:
            result.reason = reject
            if reject != "poisoned" and not routing_logged:
                self.log_error(f, aer.MALF if reject == "malformed mps" else aer.UNSUP, header)
            if posted:
                result.action = "drop"
            else:
                result.action = "ur"
                completer = self.cfg.rid(f if f is not None else 0)
                result.completion = tlps.completion(
                    completer, tlp.requester_id, tlp.tag, tlps.CPL_UR,
                    tlp.get_be_byte_count() or 1, first_byte_lower(tlp), attr=tlp.attr,
                    tc=tlp.tc)
                result.completion_stream = self.protection(f) if f is not None else None
            return result

        offset = addr - self.cfg.func_bar(f)
        if self.cfg.msix[f].region(offset):
            return self.msix_access(tlp, f, offset, posted, result)
        result.action = "deliver"
        result.offset = offset
        if posted:
            result.axi_writes.append(mmio_write_burst(offset, tlp.length, tlp.first_be,
                                                      tlp.last_be, bytes(tlp.data)))
        else:
            result.axi_reads, result.read_blocks = mmio_read_plan(offset, tlp)
            result.completion_stream = self.protection(f)
        return result


    def msix_access(self, tlp, f, offset, posted, result):
        """A table or PBA request that its function's state lets through."""
        table = self.cfg.msix[f]
        if not (tlp.length == 1 or (tlp.length == 2 and offset % 8 == 0)):
            result.reason = "msix size"
            self.log_error(f, aer.COMP_ABORT, tlps.header_bytes(tlp), ca_sent=not posted)
            if not posted:
                result.action = "ca"
                result.completion = tlps.completion(
                    self.cfg.rid(f), tlp.requester_id, tlp.tag, tlps.CPL_CA,
                    tlp.get_be_byte_count() or 1, first_byte_lower(tlp), attr=tlp.attr,
                    tc=tlp.tc)
                result.completion_stream = self.protection(f)
            return result
        result.action = "msix"
        result.reason = "msix " + table.region(offset)
        if posted:
            data = bytes(tlp.data)
            for dw in range(tlp.length):
                be = tlp.first_be if dw == 0 else tlp.last_be
                if be == 0xF:
                    table.write_dw(offset + 4 * dw, int.from_bytes(data[4 * dw:4 * dw + 4],
                                                                   "little"))
            self.msix_service()
            return result
        value = mask = 0
        for dw in range(tlp.length):
            v, m = table.read_dw(offset + 4 * dw)
            value |= v << (32 * dw)
            mask |= m << (32 * dw)
        result.mask = mask
        result.completion = tlps.completion(
            self.cfg.rid(f), tlp.requester_id, tlp.tag, tlps.CPL_SC, tlp.get_be_byte_count(),
            (tlp.address + tlp.get_first_be_offset()) & 0x7F,
            value.to_bytes(4 * tlp.length, "little"), attr=tlp.attr, tc=tlp.tc)
        result.completion_stream = self.protection(f)
        return result


def logged_header(result):
    """Header for the log: as received, so a reserved status stays visible."""
    raw = getattr(result, "raw_header", None)
    if raw is not None:
        return raw
    header = tlps.header_bytes(result.tlp)
    if getattr(result, "raw_status", None) is not None:
        header = tlps.with_status(header, 0, result.raw_status)
    return header


# ----------------------------------------------------------------------------
# MMIO transaction shapes
# ----------------------------------------------------------------------------
def first_byte_lower(tlp):
    """Lower address of a memory read's UR or CA: its first enabled byte, or the
    DW address when no byte is enabled."""
    offset = tlp.get_first_be_offset() if tlp.first_be else 0
    return (tlp.address + offset) & 0x7F


def malformed_memory(tlp):
    """Checks of the parser: payload over 256 bytes or a 4 KiB crossing."""
    if tlps.kind(tlp) == "mwr" and tlp.length > 64:
        return True
    return (tlp.address & 0xFFF) + 4 * tlp.length > 0x1000

def byte_enables(length, fbe, lbe):
    """Enable of each payload byte."""
    enables = []
    for dw in range(length):
        be = fbe if dw == 0 else (lbe if dw == length - 1 else 0xF)
        enables.extend(bool(be >> i & 1) for i in range(4))
    return enables


def mmio_write_burst(offset, length, fbe, lbe, data):
    """One AXI write burst: (awaddr, [(lane bytes dict)] per beat)."""
    enables = byte_enables(length, fbe, lbe)
    first_word = offset // 8
    last_word = (offset + 4 * length - 1) // 8
    beats = []
    for word in range(first_word, last_word + 1):
        lanes = {}
        for lane in range(8):
            index = word * 8 + lane - offset
            if 0 <= index < 4 * length and enables[index]:
                lanes[lane] = data[index]
        beats.append(lanes)
    return (offset, beats)


def mmio_read_plan(offset, tlp):
    """AXI read bursts per 64-byte block, and the completion of each block."""
    start = offset
    end = offset + 4 * tlp.length
    first_byte = start + tlp.get_first_be_offset()
    last_byte = end - tlp.get_last_be_offset()
    if tlp.first_be == 0:
        first_byte, last_byte = start, start + 1
    reads, blocks = [], []
    block = start & ~63
    while block < end:
        lo = max(start, block)
        hi = min(end, block + 64)
        beats = (hi - 1) // 8 - lo // 8 + 1
        reads.append((lo, beats))
        first = max(first_byte, lo)
        blocks.append({"lo": lo, "hi": hi, "byte_count": max(last_byte - first, 0),
                       "lower": first & 0x7F, "dw": (hi - lo) // 4})
        block += 64
    return reads, blocks
