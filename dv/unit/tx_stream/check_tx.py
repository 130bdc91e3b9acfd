#!/usr/bin/env python3
# =============================================================================
# check_tx.py : scoreboard for the transmit stream testbench log
# =============================================================================
"""Check every transmitted TLP of one testbench run against its enqueued TLPs.

Stream TLPs are decrypted with the cryptography package, counters must run
without a gap per key, and the ordering, fence, binding and tag-report rules
of the transmit stream engine are checked. Prints one summary line.
"""

import argparse
import collections
import re
import sys

import gcm_ref

SRC_P, SRC_NP, SRC_CFG, SRC_RTR, SRC_MMIO, SRC_MXP, SRC_MXC = range(7)
POSTED = (SRC_P, SRC_MXP)
COMPLETIONS = (SRC_CFG, SRC_RTR, SRC_MMIO, SRC_MXC)
CAUSE_EXHAUST = 3
CAUSE_KEY = 5
FENCE_DELAY = 5


class Run:
    def __init__(self):
        self.params = {}
        self.binds = collections.defaultdict(list)
        self.fences = {}
        self.keysets = collections.defaultdict(list)
        self.ctrsets = collections.defaultdict(list)
        self.keyvalid = collections.defaultdict(list)
        self.acc = {}
        self.ins = {}
        self.outs = []
        self.tagdrops = []
        self.takes = []
        self.sfails = []
        self.windows = []
        self.idle = []
        self.stat = None
        self.cover = ""
        self.reset = None
        self.reset_end = None
        self.gate = None
        self.tb_errors = []
        self.ended = False


def parse(path):
    run = Run()
    with open(path) as handle:
        for line in handle:
            f = line.split()
            if not f:
                continue
            kind = f[0]
            if kind == "TEST":
                keys = ["name", "seed", "data_w", "seg_n", "func_n", "stream_n", "key_w",
                        "tag_w", "ctr_w"]
                run.params = dict(zip(keys, [f[1]] + [int(x) for x in f[2:]]))
            elif kind == "BIND":
                run.binds[int(f[2])].append((int(f[1]), int(f[3]), int(f[4])))
            elif kind == "FENCE":
                run.fences.setdefault(int(f[2]), int(f[1]))
            elif kind == "KEYSET":
                run.keysets[int(f[2])].append((int(f[1]), int(f[3])))
            elif kind == "CTRSET":
                run.ctrsets[int(f[2])].append((int(f[1]), int(f[3]), int(f[4])))
            elif kind == "KEYVALID":
                run.keyvalid[int(f[2])].append((int(f[1]), int(f[3])))
            elif kind == "ACC":
                run.acc[int(f[2])] = int(f[1])
            elif kind == "IN":
                tlp_id = int(f[2])
                run.ins[tlp_id] = dict(
                    cycle=int(f[1]), id=tlp_id, src=int(f[3]), func=int(f[4]), h4=int(f[5]),
                    trep=int(f[6]), hdr=bytes.fromhex(f[7]),
                    payload=b"" if f[8] == "-" else bytes.fromhex(f[8]))
            elif kind == "OUT":
                run.outs.append((int(f[1]), bytes.fromhex(f[2]), int(f[3])))
            elif kind == "GTAKE":
                run.takes.append((int(f[1]), int(f[2]), int(f[3])))
            elif kind == "TAGDROP":
                run.tagdrops.append((int(f[1]), int(f[2])))
            elif kind == "SFAIL":
                run.sfails.append((int(f[1]), int(f[2]), int(f[3])))
            elif kind == "WINDOW":
                run.windows.append((int(f[1]), int(f[2])))
            elif kind == "IDLE":
                run.idle.append(int(f[1]))
            elif kind == "RESET":
                run.reset = int(f[1])
            elif kind == "RESETEND":
                run.reset_end = int(f[1])
            elif kind == "GATE":
                run.gate = int(f[1])
            elif kind == "COVER":
                run.cover = " ".join(f[1:])
            elif kind == "STAT":
                run.stat = [int(x) for x in f[1:]]
            elif kind == "TBERR":
                run.tb_errors.append(line.strip())
            elif kind == "END":
                run.ended = True
    return run


def binding_at(run, func, cycle):
    bound, stream = 0, 0
    for when, b, s in run.binds[func]:
        if when <= cycle:
            bound, stream = b, s
    return bound, stream


def binding_changed_after(run, func, cycle):
    start = binding_at(run, func, cycle)
    return any(when > cycle and (b, s) != start for when, b, s in run.binds[func])


def same_binding(first, second):
    """Bindings match when both are unbound, or bound to one stream."""
    return first[0] == second[0] and (not first[0] or first[1] == second[1])


def gated_outcome(run, entry, accepted):
    """Outcome fixed by a binding change before the gate cycle.

    No TLP reaches the stream stage before the gate, so a TLP queued under a
    binding that has changed by then meets the change there. A request is
    discarded, a configuration completion leaves in the clear as queued, and
    any other completion leaves as a completer abort without data. Other
    TLPs give None.
    """
    if run.gate is None or accepted >= run.gate:
        return None
    func = entry["func"]
    if any(when > run.gate for when, _, _ in run.binds[func]):
        return None
    if same_binding(binding_at(run, func, accepted), binding_at(run, func, run.gate)):
        return None
    if entry["src"] in POSTED + (SRC_NP,):
        return "discard"
    return "clear" if entry["src"] == SRC_CFG else "abort"


def key_valid_at(run, key, cycle):
    valid = ((key >> 1) & 3) != 3
    for when, value in run.keyvalid[key]:
        if when <= cycle:
            valid = bool(value)
    return valid


def key_invalid_after(run, key, cycle):
    if not key_valid_at(run, key, cycle):
        return True
    return any(when > cycle and not value for when, value in run.keyvalid[key])


def key_start(run, key, load):
    for _, n, value in run.ctrsets[key]:
        if n == load:
            return value
    return None


def ca_form(hdr):
    out = bytearray(hdr[:12])
    out[0] = 0x0A
    out[2] &= 0xFC
    out[3] = 0
    out[6] = (out[6] & 0x1F) | 0x80
    return bytes(out)


def parse_tlp(data):
    info = {"stream_tlp": data[0] == 0x9E}
    pos = 0
    if info["stream_tlp"]:
        info["stream"] = data[1]
        info["sub"] = data[2] >> 6
        info["kset"] = (data[2] >> 5) & 1
        info["disc"] = (data[2] >> 4) & 1
        info["prefix_ok"] = (data[2] & 0x0F) == 0 and data[3] == 0
        info["counter"] = int.from_bytes(data[4:12], "big")
        pos = 12
    fmt = data[pos] >> 5
    hdw = 4 if fmt & 1 else 3
    length = ((data[pos + 2] & 3) << 8) | data[pos + 3] if fmt & 2 else 0
    if fmt & 2 and length == 0:
        length = 1024
    info["hdr"] = data[pos:pos + 4 * hdw]
    info["id"] = (data[pos + 4] << 8) | data[pos + 5]
    pos += 4 * hdw
    info["payload"] = data[pos:pos + 4 * length]
    pos += 4 * length
    if info["stream_tlp"]:
        info["tag"] = data[pos:pos + 16]
        pos += 16
    info["length_ok"] = pos == len(data)
    return info


def check(run, limits):
    errors = []
    notes = []

    def error(text):
        if len(errors) < 40:
            errors.append(text)
        else:
            errors.append(None)

    if not run.ended:
        error("log ends before the test finished")
    errors.extend(run.tb_errors[:20])
    ctr_max = (1 << run.params.get("ctr_w", 64)) - 1
    tag_mask = (1 << run.params.get("tag_w", 7)) - 1

    seen = {}
    out_order = []
    counters = collections.defaultdict(list)
    reports_expected = collections.Counter()
    latency_stream = []
    latency_clear = []
    held_over_fence = 0
    gated = collections.Counter()
    released = 0
    ksets = collections.defaultdict(list)
    # A reset discards the messages in flight, so the order restarts after it.
    reset_at = run.reset if run.reset is not None else -1
    takes = {False: [t for t in run.takes if t[0] < reset_at],
             True: [t for t in run.takes if t[0] >= reset_at]}
    take_index = {False: 0, True: 0}

    for position, (cycle, data, offered) in enumerate(run.outs):
        info = parse_tlp(data)
        tlp_id = info["id"]
        if not info["length_ok"]:
            error(f"out {cycle}: length does not match framing")
            continue
        entry = run.ins.get(tlp_id)
        if entry is None:
            error(f"out {cycle}: TLP {tlp_id} was never enqueued")
            continue
        if tlp_id in seen:
            error(f"out {cycle}: TLP {tlp_id} transmitted twice")
            continue
        seen[tlp_id] = (position, cycle, info)
        if run.reset is not None and entry["cycle"] < run.reset <= cycle:
            error(f"TLP {tlp_id} queued before the reset left after it")
        out_order.append(tlp_id)
        accepted = run.acc.get(tlp_id, entry["cycle"])
        rec_bound, rec_stream = binding_at(run, entry["func"], accepted)
        is_cpl = entry["src"] in COMPLETIONS
        is_cfg = entry["src"] == SRC_CFG
        is_request = not is_cpl
        fence = run.fences.get(entry["func"])
        outcome = gated_outcome(run, entry, accepted)
        converted = False
        if outcome == "discard":
            error(f"TLP {tlp_id}: request left after its binding changed")
        elif outcome == "clear":
            if info["stream_tlp"]:
                error(f"TLP {tlp_id}: configuration completion sent on a stream after its "
                      f"binding changed")
            elif (info["hdr"][6] >> 5) != 0:
                error(f"TLP {tlp_id}: configuration completion without Successful Completion")
            else:
                gated[("clear", rec_bound)] += 1
        elif outcome == "abort":
            if info["stream_tlp"] or info["hdr"] != ca_form(entry["hdr"]):
                error(f"TLP {tlp_id}: completion not turned into a completer abort after its "
                      f"binding changed")
            else:
                gated[("abort", rec_bound)] += 1
        if info["hdr"] != entry["hdr"]:
            if is_cfg:
                error(f"TLP {tlp_id}: configuration completion header changed")
                continue
            if is_cpl and info["hdr"] == ca_form(entry["hdr"]):
                converted = True
                if not binding_changed_after(run, entry["func"], accepted):
                    error(f"TLP {tlp_id}: completer abort without a binding change")
            else:
                error(f"TLP {tlp_id}: header differs")
                continue
        if info["stream_tlp"]:
            latency_stream.append(cycle - entry["cycle"])
            if converted:
                error(f"TLP {tlp_id}: converted completion sent on a stream")
            if not info["prefix_ok"]:
                error(f"TLP {tlp_id}: reserved prefix bits set")
            if not rec_bound or info["stream"] != rec_stream:
                error(f"TLP {tlp_id}: stream {info['stream']} but recorded binding "
                      f"{rec_bound}/{rec_stream}")
            expected_sub = 0 if entry["src"] in POSTED else (1 if entry["src"] == SRC_NP else 2)
            if info["sub"] != expected_sub:
                error(f"TLP {tlp_id}: sub-stream {info['sub']} for source {entry['src']}")
            # Stream TLPs leave in the order the GCM took them, and each one is
            # encrypted with the rows its key held when it was taken.
            key = (info["stream"] << 3) | (info["sub"] << 1) | info["kset"]
            epoch = cycle >= reset_at
            if take_index[epoch] >= len(takes[epoch]):
                error(f"TLP {tlp_id}: no GCM message for it")
                continue
            _, take_key, load = takes[epoch][take_index[epoch]]
            take_index[epoch] += 1
            if take_key != key:
                error(f"TLP {tlp_id}: key {key} but the GCM took key {take_key}")
                continue
            start = key_start(run, key, load)
            if start is None:
                error(f"TLP {tlp_id}: encrypted with rows of key {key} that no load wrote")
                continue
            counters[(key, load)].append((info["counter"], tlp_id, start))
            ksets[info["stream"]].append(info["kset"])
            prefix = bytearray(data[0:4])
            prefix[2] &= 0xEF
            iv = bytes(prefix) + data[4:12]
            aad = bytes(prefix) + info["hdr"]
            plain = gcm_ref.open_message(key, load, iv, aad, info["payload"], info["tag"],
                                         info["disc"])
            if plain is None:
                error(f"TLP {tlp_id}: tag check failed (discard {info['disc']})")
            elif plain != entry["payload"]:
                error(f"TLP {tlp_id}: decrypted payload differs")
            # A first beat offered to the controller may not change while it
            # waits, so the fence rule applies from the cycle it is offered.
            if info["disc"]:
                if not is_request or fence is None or fence > offered:
                    error(f"TLP {tlp_id}: discard TLP without a fence")
                if entry["src"] == SRC_NP and entry["trep"]:
                    reports_expected[entry["hdr"][6] & tag_mask] += 1
            elif (is_request and fence is not None and
                  offered < fence + FENCE_DELAY <= cycle):
                held_over_fence += 1
            if (not info["disc"] and is_request and fence is not None and
                    offered >= fence + FENCE_DELAY):
                error(f"TLP {tlp_id}: request of fenced function {entry['func']} offered "
                      f"at {offered} and taken at {cycle}, fence at {fence}")
        else:
            latency_clear.append(cycle - entry["cycle"])
            if converted:
                if info["payload"]:
                    error(f"TLP {tlp_id}: completer abort carries data")
            else:
                if rec_bound and is_cfg and binding_changed_after(run, entry["func"], accepted):
                    released += 1
                elif rec_bound:
                    error(f"TLP {tlp_id}: function {entry['func']} recorded bound but sent clear")
                if info["payload"] != entry["payload"]:
                    error(f"TLP {tlp_id}: payload differs")
                if is_request and fence is not None and accepted > fence:
                    error(f"TLP {tlp_id}: clear request of fenced function queued at "
                          f"{accepted} left at {cycle}")

    # counters run without a gap from the loaded start, never past the maximum
    for (key, load), values in counters.items():
        expected = values[0][2]
        for value, tlp_id, _ in values:
            if value != expected:
                error(f"key {key} load {load}: TLP {tlp_id} counter {value:#x}, "
                      f"expected {expected:#x}")
                expected = value
            if value > ctr_max:
                error(f"key {key}: counter past the maximum")
            expected += 1

    # key-set changes follow the firmware switches
    for stream, values in ksets.items():
        changes = sum(1 for a, b in zip(values, values[1:]) if a != b)
        if changes > len(run.keysets[stream]):
            error(f"stream {stream}: key set changed {changes} times for "
                  f"{len(run.keysets[stream])} switches")

    # ordering
    position_of = {tlp_id: seen[tlp_id][0] for tlp_id in seen}
    by_queue = collections.defaultdict(list)
    for tlp_id in sorted(run.ins, key=lambda i: (run.ins[i]["cycle"], i)):
        entry = run.ins[tlp_id]
        queue = {SRC_P: "p", SRC_MXP: "p", SRC_NP: "np"}.get(entry["src"], "cpl")
        by_queue[queue].append(tlp_id)
    for queue, ids in by_queue.items():
        sent = [position_of[i] for i in ids if i in position_of]
        if sent != sorted(sent):
            error(f"{queue} queue order not kept")
    posted = [(run.ins[i]["cycle"], position_of[i]) for i in by_queue["p"] if i in position_of]
    for queue in ("np", "cpl"):
        for tlp_id in by_queue[queue]:
            if tlp_id not in position_of:
                continue
            cycle = run.ins[tlp_id]["cycle"]
            for posted_cycle, posted_position in posted:
                if posted_cycle < cycle and posted_position > position_of[tlp_id]:
                    error(f"TLP {tlp_id} passed an older posted TLP")
                    break

    # TLPs never transmitted
    failed_streams = {stream for _, stream, _ in run.sfails}
    for tlp_id, entry in run.ins.items():
        if tlp_id in seen:
            continue
        accepted = run.acc.get(tlp_id, entry["cycle"])
        rec_bound, rec_stream = binding_at(run, entry["func"], accepted)
        is_request = entry["src"] in POSTED + (SRC_NP,)
        sub = 0 if entry["src"] in POSTED else (1 if entry["src"] == SRC_NP else 2)
        reason = None
        if run.reset is not None and entry["cycle"] < run.reset:
            continue
        if is_request and entry["func"] in run.fences:
            reason = "fence"
        elif is_request and binding_changed_after(run, entry["func"], accepted):
            reason = "binding"
        elif rec_bound and rec_stream in failed_streams:
            reason = "stream failed"
        elif rec_bound and any(key_invalid_after(run, (rec_stream << 3) | (sub << 1) | k, accepted)
                               for k in (0, 1)):
            reason = "key invalid"
        if gated_outcome(run, entry, accepted) in ("clear", "abort"):
            reason = None
        if reason is None:
            error(f"TLP {tlp_id} (source {entry['src']}, function {entry['func']}) lost")
        if entry["src"] == SRC_NP and entry["trep"]:
            reports_expected[entry["hdr"][6] & tag_mask] += 1
    reports = collections.Counter(tag for _, tag in run.tagdrops)
    if reports != reports_expected:
        error(f"tag reports {sorted(reports.elements())} expected "
              f"{sorted(reports_expected.elements())}")

    # stream failures have a cause
    for cycle, stream, cause in run.sfails:
        if cause == CAUSE_EXHAUST:
            used = [values[-1][0] for (key, _), values in counters.items() if key >> 3 == stream]
            if ctr_max not in used:
                error(f"stream {stream}: exhausted at {cycle} without reaching the maximum")
        elif cause == CAUSE_KEY:
            keys = [(stream << 3) | (sub << 1) | k for sub in range(3) for k in (0, 1)]
            if all(key_valid_at(run, key, cycle - 1) and key_valid_at(run, key, cycle - 2)
                   for key in keys):
                error(f"stream {stream}: key failure at {cycle} with every key valid")
        else:
            error(f"stream {stream}: unexpected failure cause {cause}")

    # measurements
    if latency_stream:
        notes.append(f"stream latency {min(latency_stream)}..{max(latency_stream)}")
    if latency_clear:
        notes.append(f"clear latency {min(latency_clear)}..{max(latency_clear)}")
    if limits.max_latency and latency_stream and max(latency_stream) > limits.max_latency:
        error(f"stream latency {max(latency_stream)} above {limits.max_latency}")
    if run.stat and run.stat[0] >= 0:
        first, last, busy, _ = run.stat
        span = last - first + 1
        idle = span - busy
        notes.append(f"idle beats {idle} of {span} ({100.0 * idle / span:.2f}%)")
        if limits.max_idle is not None and 100.0 * idle / span > limits.max_idle:
            error(f"idle beats {100.0 * idle / span:.2f}% above {limits.max_idle}%")
    for start, end in run.windows:
        idle = sum(1 for c in run.idle if start <= c <= end)
        notes.append(f"idle beats {idle} in switch window {start}..{end}")
        if idle > limits.window_idle:
            error(f"{idle} idle beats around the key-set switch")
    if limits.all_sent:
        lost = [i for i in run.ins if i not in seen]
        if lost:
            error(f"{len(lost)} TLPs not sent, first {min(lost)}")
    if limits.no_sfail and run.sfails:
        error(f"stream failure {run.sfails[0]}")
    if limits.expect_sfail is not None:
        if limits.expect_sfail not in {cause for _, _, cause in run.sfails}:
            error(f"no stream failure with cause {limits.expect_sfail}")
    if limits.last_once is not None:
        last = [tlp_id for (key, _), values in counters.items() if key == limits.last_once
                for value, tlp_id, _ in values if value == ctr_max]
        if len(last) != 1:
            error(f"key {limits.last_once}: {len(last)} TLPs with the all-ones counter, expected 1")
        refused = re.search(r"exhaust_bypass (\d+)", run.cover or "")
        if not refused or int(refused.group(1)) == 0:
            error("no TLP was refused in the cycle after the last counter was taken")
    if limits.expect_discard and not any(seen[i][2].get("disc") for i in seen):
        error("no discard TLP seen")
    if limits.expect_ca and not any(
            seen[i][2]["hdr"] != run.ins[i]["hdr"] for i in seen):
        error("no completer abort seen")
    if limits.expect_release:
        for kind in ("clear", "abort"):
            for bound in (0, 1):
                if gated[(kind, bound)] == 0:
                    error(f"no {kind} completion of a function recorded "
                          f"{'bound' if bound else 'unbound'} after a binding change")
    if run.gate is not None:
        notes.append("after the binding change: " + ", ".join(
            f"{kind} from {'bound' if bound else 'unbound'} {gated[(kind, bound)]}"
            for kind in ("clear", "abort") for bound in (0, 1)))
    if released:
        notes.append(f"{released} configuration completions recorded bound left clear")
    if run.fences:
        notes.append(f"{held_over_fence} requests offered before the fence limit and taken after")
    notes.append(f"{len(run.ins)} in, {len(run.outs)} out, {len(run.tagdrops)} tag reports")
    if run.cover:
        notes.append(run.cover)
    return [e for e in errors if e is not None], notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--max-latency", type=int, default=0)
    parser.add_argument("--max-idle", type=float, default=None)
    parser.add_argument("--window-idle", type=int, default=2)
    parser.add_argument("--expect-sfail", type=int, default=None)
    parser.add_argument("--expect-discard", action="store_true")
    parser.add_argument("--last-once", type=int, default=None)
    parser.add_argument("--expect-ca", action="store_true")
    parser.add_argument("--expect-release", action="store_true")
    parser.add_argument("--all-sent", action="store_true")
    parser.add_argument("--no-sfail", action="store_true")
    args = parser.parse_args()
    run = parse(args.log)
    errors, notes = check(run, args)
    for text in errors:
        print(f"  error: {text}")
    print(f"  {run.params.get('name')}: " + "; ".join(notes))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
