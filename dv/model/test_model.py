#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-test of the reference model
# ============================================================================
import io
import os
import sys
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cocotbext.pcie.core.tlp import TlpType  # noqa: E402
from cryptography.hazmat.primitives.ciphers import (Cipher, algorithms,  # noqa: E402
                                                    modes)
from spk_model import Params, aer, tlps, wire  # noqa: E402
from spk_model.endpoint import (RX, TX, Endpoint, mmio_read_plan,  # noqa: E402
                                mmio_write_burst)
from spk_model.host import Environment                         # noqa: E402

CASES = []


def case(function):
    CASES.append(function)
    return function


def load_stream(ep, s, key_set=0, counter=0x100):
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, s, sub, key_set, bytes([s, sub, key_set]) * 10 + b"xy",
                        counter)


# ----------------------------------------------------------------------------
# Stream format
# ----------------------------------------------------------------------------
@case
def worked_example():
    key = bytes(range(32))
    header = bytes.fromhex("40000002030000FF80001000")
    tlp = tlps.mem_write(0x0300, 0x80001000, bytes.fromhex("1011121314151617"))
    assert tlps.header_bytes(tlp) == header
    sealed = wire.seal(key, 5, 0, 1, 0x102, header, bytes.fromhex("1011121314151617"))
    assert sealed[:4] == bytes.fromhex("9E052000")
    assert sealed[4:12] == bytes.fromhex("0000000000000102")
    iv, aad = wire.gcm_inputs(5, 0, 1, 0x102, header)
    assert iv == bytes.fromhex("9E0520000000000000000102")
    assert aad == bytes.fromhex("9E05200040000002030000FF80001000")
    assert sealed[24:32] == bytes.fromhex("5BD1CD2505441F6A")
    assert wire.length_block(16, 8, 0) == bytes.fromhex("00000000000000800000000000000040")
    assert wire.length_block(16, 8, 1) == bytes.fromhex("80000000000000800000000000000040")
    assert wire.hash_key(key) == bytes.fromhex("F29000B62A499FD0A9F39A6ADD2E7780")
    assert sealed[32:] == bytes.fromhex("FDB3A23C260C5DB7DAEE315E9BC0407C")
    discard = wire.seal(key, 5, 0, 1, 0x102, header, bytes.fromhex("1011121314151617"), 1)
    assert discard[:4] == bytes.fromhex("9E053000")
    assert discard[32:] == bytes.fromhex("0F23A28A0C45C267731DAB3446EE37FC")
    data, sop, eop, ptr = wire.to_beats([sealed], 2)[0]
    expected = [0x0020059E, 0x00000000, 0x02010000, 0x02000040, 0xFF000003, 0x00100080,
                0x25CDD15B, 0x6A1F4405, 0x3CA2B3FD, 0xB75D0C26, 0x5E31EEDA, 0x7C40C09B]
    for k, value in enumerate(expected):
        assert (data >> (32 * k)) & 0xFFFFFFFF == value, k
    assert (sop, eop, ptr) == (1, 2, 3 << 3)


@case
def worked_example_delivery():
    ep = Endpoint(Params("large"))
    ep.cfg.apply(0, 0x10, 0xF, 0x80000000)
    ep.cfg.apply(0, 0x04, 0x3, 0x6)
    ep.cfg.bus = 0
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, 5, sub, 0, bytes(32), 0)
    ep.key_load(RX, 5, 0, 1, bytes(range(32)), 0x102)
    assert ep.command(8, 0, 5, 0) == 0
    assert [ep.command(op, 0, 5, 0) for op in (1, 2, 3)] == [0, 0, 0]
    header = bytes.fromhex("40000002030000FF80001000")
    sealed = wire.seal(bytes(range(32)), 5, 0, 1, 0x102, header,
                       bytes.fromhex("1011121314151617"))
    disp = ep.receive(sealed)
    assert disp.action == "deliver", disp.reason
    addr, beats = disp.axi_writes[0]
    assert addr == 0x1000 and len(beats) == 1
    assert sum(beats[0][lane] << (8 * lane) for lane in range(8)) == 0x1716151413121110


@case
def seal_open_round_trip():
    key = bytes(range(1, 33))
    header = tlps.header_bytes(tlps.mem_read(0x0201, 0x1_0000_0040, 64, 9))
    sealed = wire.seal(key, 3, 1, 0, 7, header, b"")
    fields, got_header, plain = wire.open_tlp(key, sealed)
    assert plain == b"" and got_header == header and fields["sub"] == 1
    bad = sealed[:-1] + bytes([sealed[-1] ^ 0x80])
    assert wire.open_tlp(key, bad)[2] is None
    discard = wire.seal(key, 3, 1, 0, 7, header, b"", discard=1)
    assert wire.open_tlp(key, discard)[2] == b""
    assert len(wire.to_beats([sealed, sealed], 2)) == 2


# ----------------------------------------------------------------------------
# Integrity-only streams
# ----------------------------------------------------------------------------
def gf_multiply(x, y):
    """Product in GF(2^128) with the bit order of GCM, blocks as big-endian ints."""
    product = 0
    for bit in range(127, -1, -1):
        if (x >> bit) & 1:
            product ^= y
        y = (y >> 1) ^ (0xE1 << 120) if y & 1 else y >> 1
    return product


def ghash(hash_block, data):
    h = int.from_bytes(hash_block, "big")
    state = 0
    for start in range(0, len(data), 16):
        state = gf_multiply(state ^ int.from_bytes(data[start:start + 16], "big"), h)
    return state.to_bytes(16, "big")


def padded(data):
    return data + bytes(-len(data) % 16)


def aes_block(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def reference_tag(key, dw0, counter, header, text, discard=0):
    """GCM tag over the bytes on the wire, by a route apart from the model's."""
    iv = dw0 + counter.to_bytes(8, "big")
    aad = dw0 + header
    lengths = ((8 * len(aad)) | (discard << 63)).to_bytes(8, "big") \
        + (8 * len(text)).to_bytes(8, "big")
    digest = ghash(aes_block(key, bytes(16)), padded(aad) + padded(text) + lengths)
    mask = aes_block(key, iv + bytes([0, 0, 0, 1]))
    return bytes(a ^ b for a, b in zip(digest, mask))


def integrity_dw0(stream, sub, key_set, discard=0):
    return bytes([0x9E, stream, sub << 6 | key_set << 5 | discard << 4 | 0x08, 0x00])


@case
def reference_tag_matches_worked_example():
    key = bytes(range(32))
    header = bytes.fromhex("40000002030000FF80001000")
    text = bytes.fromhex("5BD1CD2505441F6A")
    dw0 = bytes.fromhex("9E052000")
    assert reference_tag(key, dw0, 0x102, header, text) == \
        bytes.fromhex("FDB3A23C260C5DB7DAEE315E9BC0407C")
    assert reference_tag(key, dw0, 0x102, header, text, discard=1) == \
        bytes.fromhex("0F23A28A0C45C267731DAB3446EE37FC")


@case
def integrity_only_tags():
    lengths = list(range(0, 320, 4)) + [1, 3, 15, 17, 33, 255, 4096]
    for index, nbytes in enumerate(lengths):
        key = bytes((7 * index + k) & 0xFF for k in range(32))
        stream, sub, key_set = index % 16, index % 3, (index >> 1) & 1
        counter = (0x0123456789AB0000 * (index + 1)) & wire.CTR_MAX
        if nbytes % 4:
            header = bytes.fromhex("40000000030000FF80001000")
        else:
            address = 0x1_2000_0000 if index % 2 else 0x8000_0000
            header = tlps.header_bytes(tlps.mem_write(0x0300, address, bytes(max(nbytes, 4))))
            header = header if nbytes else bytes([header[0] & 0xBF]) + header[1:]
        payload = bytes((31 * index + 5 * k + 1) & 0xFF for k in range(nbytes))
        sealed = wire.seal(key, stream, sub, key_set, counter, header, payload, integrity=1)
        dw0 = integrity_dw0(stream, sub, key_set)
        tag = reference_tag(key, dw0, counter, header, payload)
        assert sealed[:4] == dw0, nbytes
        assert sealed[4:12] == counter.to_bytes(8, "big")
        assert sealed[12:12 + len(header)] == header
        assert sealed[12 + len(header):-16] == payload, nbytes
        assert sealed[-16:] == tag, nbytes
        fields, got_header, plain = wire.open_tlp(key, sealed)
        assert fields["integrity"] == 1 and fields["reserved"] == 0 and plain == payload
        assert got_header == header and wire.open_tlp(key, sealed, 1)[2] == payload

        # discard
        discard = wire.seal(key, stream, sub, key_set, counter, header, payload, discard=1,
                            integrity=1)
        hash_block = aes_block(key, bytes(16))
        assert discard[:4] == integrity_dw0(stream, sub, key_set, 1)
        assert discard[-16:] == bytes(a ^ b for a, b in zip(tag, hash_block)), nbytes
        assert discard[-16:] == reference_tag(key, dw0, counter, header, payload, 1)
        assert discard[12 + len(header):-16] == payload
        assert wire.open_tlp(key, discard)[2] == payload

        # flipped mode bit and payload byte
        flipped = bytearray(sealed)
        flipped[2] ^= 0x08
        assert wire.open_tlp(key, bytes(flipped))[2] is None
        assert wire.open_tlp(key, bytes(flipped), 0)[2] is None
        assert wire.open_tlp(key, sealed, 0)[2] is None
        if nbytes:
            flipped = bytearray(sealed)
            flipped[12 + len(header) + index % nbytes] ^= 0x01
            assert wire.open_tlp(key, bytes(flipped))[2] is None, nbytes


def integrity_endpoint(integrity):
    ep = Endpoint(Params("large"))
    ep.cfg.apply(0, 0x10, 0xF, 0x80000000)
    ep.cfg.apply(0, 0x04, 0x3, 0x6)
    key = bytes(range(0x40, 0x60))
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, 6, sub, 0, key, 0x30)
    assert ep.command(8, 0, 6, 0, integrity=integrity) == 0
    assert [ep.command(op, 0, 6, 0) for op in (1, 2, 3)] == [0, 0, 0]
    write = tlps.mem_write(0, 0x80000200, bytes(range(0x10, 0x30)))
    return ep, key, tlps.header_bytes(write), bytes(write.data)


@case
def integrity_only_receive():
    ep, key, header, payload = integrity_endpoint(1)
    assert ep.integrity[6] == 1 and ep.integrity[5] == 0
    sealed = wire.seal(key, 6, 0, 0, 0x30, header, payload, integrity=1)
    disp = ep.receive(sealed)
    assert disp.action == "deliver", disp.reason
    addr, beats = disp.axi_writes[0]
    assert addr == 0x200 and len(beats) == 4
    assert bytes(beats[word][lane] for word in range(4) for lane in range(8)) == payload
    sealed = wire.seal(key, 6, 0, 0, 0x31, header, payload, discard=1, integrity=1)
    disp = ep.receive(sealed)
    assert disp.counted_discard and ep.discard_count == 1 and not ep.failed[6]

    # a flipped mode bit fails the tag, and so does a flipped payload byte
    flipped = bytearray(wire.seal(key, 6, 0, 0, 0x32, header, payload, integrity=1))
    flipped[2] ^= 0x08
    disp = ep.receive(bytes(flipped))
    assert disp.reason == "tag failure" and disp.stream_fail == (6, 1)
    assert ep.rx_next[(6, 0, 0)] == 0x33
    ep, key, header, payload = integrity_endpoint(1)
    flipped = bytearray(wire.seal(key, 6, 0, 0, 0x30, header, payload, integrity=1))
    flipped[len(header) + 12 + 5] ^= 0x01
    assert ep.receive(bytes(flipped)).stream_fail == (6, 1)

    # either mode sealed for the other stream kind fails its tag
    ep, key, header, payload = integrity_endpoint(0)
    sealed = wire.seal(key, 6, 0, 0, 0x30, header, payload, integrity=1)
    assert ep.receive(sealed).stream_fail == (6, 1)
    ep, key, header, payload = integrity_endpoint(1)
    sealed = wire.seal(key, 6, 0, 0, 0x30, header, payload)
    assert ep.receive(sealed).stream_fail == (6, 1)

    # the mode lasts until the next STREAM_ON
    ep, key, header, payload = integrity_endpoint(1)
    assert ep.command(4, 0, 6, 0) == 0 and ep.command(9, 0, 6, 0) == 0
    assert not ep.active[6] and ep.integrity[6] == 1
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, 6, sub, 0, key, 0)
    assert ep.command(8, 0, 6, 0) == 0 and ep.integrity[6] == 0


def integrity_transmit(integrity):
    env = Environment(Params("large"), 5)
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 4, sub, 0, 0x20)
            env.key_loaded(direction, 4, sub, 0)
    assert env.ep.command(8, 0, 4, 0, integrity=integrity) == 0
    env.ep.cfg.apply(0, 0x04, 3, 6)
    env.dma_write(1, 0, 0x4000, 1, 6, 1, bytes(range(64)))
    env.ep.command(1, 0, 4, 0)
    env.dma_order["w"][0]["protection"] = 4
    tlp = tlps.mem_write(0, 0x4000, bytes(range(64)))
    tlp.requester_id = tlps._id(0)
    return env, env.ep.key(TX, 4, 0, 0), tlps.header_bytes(tlp), bytes(tlp.data)


@case
def integrity_only_transmit():
    env, key, header, payload = integrity_transmit(1)
    sealed = wire.seal(key, 4, 0, 0, 0x20, header, payload, integrity=1)
    env.tx_tlp(sealed, 10)
    assert env.failed == 0 and env.passed
    env.tx_tlp(wire.seal(key, 4, 0, 0, 0x21, header, payload, discard=1, integrity=1), 11)
    assert env.failed == 0 and env.discards_seen == 1

    # encrypted on an integrity-only stream
    env, key, header, payload = integrity_transmit(1)
    quiet(lambda: env.tx_tlp(wire.seal(key, 4, 0, 0, 0x20, header, payload), 10))
    assert env.failed == 1

    # integrity-only on an encrypting stream
    env, key, header, payload = integrity_transmit(0)
    quiet(lambda: env.tx_tlp(wire.seal(key, 4, 0, 0, 0x20, header, payload, integrity=1), 10))
    assert env.failed == 1

    # mode bit or payload changed after the tag
    for position, mask in ((2, 0x08), (12 + len(header) + 9, 0x40)):
        env, key, header, payload = integrity_transmit(1)
        flipped = bytearray(wire.seal(key, 4, 0, 0, 0x20, header, payload, integrity=1))
        flipped[position] ^= mask
        quiet(lambda: env.tx_tlp(bytes(flipped), 10))
        assert env.failed >= 1


@case
def integrity_only_from_the_host():
    env = Environment(Params("large"), 3)
    key = bytes(range(0x20, 0x40))
    for direction in (RX, TX):
        for sub in range(3):
            env.key_table[(direction, 2, sub, 0)] = (key, 0x55)
            env.key_loaded(direction, 2, sub, 0)
    assert env.ep.command(8, 0, 2, 0, integrity=1) == 0
    write = tlps.mem_write(0x0300, 0x80002000, bytes(range(0xA0, 0xB4)))
    header = tlps.header_bytes(write)
    sealed = env.protect(write, 2)
    assert sealed[:4] == integrity_dw0(2, 0, 0) and sealed[24:-16] == bytes(write.data)
    assert sealed[-16:] == reference_tag(key, sealed[:4], 0x55, header, bytes(write.data))
    discard = env.protect(write, 2, discard=1)
    assert discard[:4] == integrity_dw0(2, 0, 0, 1)
    assert discard[-16:] == reference_tag(key, sealed[:4], 0x56, header, bytes(write.data), 1)


@case
def encrypting_stream_unchanged():
    # wire bytes from the model as it was before integrity-only streams
    key = bytes(range(0x20, 0x40))
    write = tlps.mem_write(0x0300, 0x80002000, bytes(range(0xA0, 0xB4)))
    read = tlps.mem_read(0x0300, 0x1_0000_0040, 64, 9)
    expected = [
        "9e020000000000000000005540000005030000ff8000200008f025724a32c1f561495d8b"
        "357277c0522aabb07be1e85116d527254ecfc5e3a1018ffc",
        "9e021000000000000000005640000005030000ff80002000c97262d0d64f38cd62e7d5de"
        "737d9fd03d755d0f66cb32ab0cae7747ceeb5a672a6825ce",
        "9e024000000000000000005520000010030009ff000000010000004063c89d577b6851db"
        "2419695adefebef2",
    ]
    env = Environment(Params("large"), 3)
    for direction in (RX, TX):
        for sub in range(3):
            env.key_table[(direction, 2, sub, 0)] = (key, 0x55)
            env.key_loaded(direction, 2, sub, 0)
    assert env.ep.command(8, 0, 2, 0) == 0 and env.ep.integrity[2] == 0
    got = [env.protect(write, 2), env.protect(write, 2, discard=1), env.protect(read, 2)]
    assert [data.hex() for data in got] == expected
    header = tlps.header_bytes(write)
    assert wire.seal(key, 2, 0, 0, 0x55, header, bytes(write.data)).hex() == expected[0]
    assert wire.parse_prefix(got[0])["integrity"] == 0
    assert wire.open_tlp(key, got[0], 0)[2] == bytes(write.data)
    assert wire.open_tlp(key, got[0], 1)[2] is None


@case
def beat_packing():
    short = bytes(16)
    beats = wire.to_beats([short, short, short], 2)
    assert len(beats) == 2
    assert beats[0][1:] == (3, 3, 3 | 3 << 3)
    long = bytes(4 * 20)
    beats = wire.to_beats([long], 2)
    assert len(beats) == 2 and beats[1][1:] == (0, 1, 3)


# ----------------------------------------------------------------------------
# Configuration space and write filter
# ----------------------------------------------------------------------------
@case
def config_reset_values():
    ep = Endpoint(Params("large"))
    read = lambda f, off: ep.cfg.read(f, off, ep.if_info(f))[0]  # noqa: E731
    assert read(0, 0x00) == 0x53501234
    assert read(0, 0x08) == 0x12000001
    assert read(0, 0x10) == 0x4
    assert read(0, 0x34) == 0x40
    assert read(0, 0x40) == 0x00028010
    assert read(0, 0x48) & 0xFFFF == 0x2910
    assert read(0, 0x100) == 0x14020001 and read(1, 0x100) == 0x00020001
    assert read(0, 0x10C) == 0x00040000 and read(0, 0x104) == 0
    assert read(0, 0x140) == 0x18010010 and read(0, 0x180) == 0x0001002E
    assert read(0, 0x184) == 1 and read(1, 0x140) == 0 and read(1, 0x180) == 0
    assert read(0, 0x14C) == 63 | 63 << 16
    assert read(0, 0x158) == 0x53510000
    assert read(0, 0x160) == 1
    assert Endpoint(Params("small")).cfg.read(0, 0x14C, (0, 0, 0, 0))[0] == 15 | 15 << 16
    assert read(0, 0x4C) == 0x85


@case
def sriov_enable_and_routing():
    ep = Endpoint(Params("large"))
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        assert ep.config_write(0, off, be, val, 2) == "allow"
    assert ep.cfg.bus == 2
    assert ep.cfg.exists(4) and not ep.cfg.exists(5)
    assert ep.cfg.route_address(0x80000010) == 0
    assert ep.cfg.route_address(0x90000000) == 1
    assert ep.cfg.route_address(0x90030004) == 4
    assert ep.cfg.route_address(0x90040000) is None
    assert ep.config_write(0, 0x150, 3, 9, 2) == "allow" and ep.cfg.num_vf == 4


@case
def write_filter_locked():
    ep = Endpoint(Params("large"))
    load_stream(ep, 0)
    ep.command(8, 0, 0, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    ep.config_write(1, 0x04, 3, 4, 2)
    for f in (0, 1, 2):
        assert [ep.command(op, f, 0, 0) for op in (1, 2, 3)] == [0, 0, 0]
    assert ep.config_write(1, 0x48, 0x1, 0x2910 | 0xF, 2) == "filter"
    assert ep.cfg.funcs[1].devctl == 0x291F and ep.state[1] == 2
    assert ep.config_write(0, 0x10, 0xF, 0x80000000, 2) == "filter"
    assert ep.state[0] == 2
    assert ep.config_write(1, 0x04, 0x3, 0x0, 2) == "error"
    assert ep.state[1] == 3 and ep.cause[1] == 1 and ep.fence[1]
    assert ep.cfg.funcs[1].command == 4
    assert ep.config_write(2, 0x48, 0x2, 0x8000, 2) == "error"
    assert ep.state[2] == 3 and ep.cause[2] == 2
    assert ep.config_write(0, 0x164, 0xF, 0xA0000000, 2) == "error"
    assert ep.cfg.vf_bar0 == 0x90000000 and ep.state[0] == 3 and ep.cause[0] == 1


@case
def sriov_write_with_locked_vf():
    ep = Endpoint(Params("small"))
    load_stream(ep, 1)
    ep.command(8, 0, 1, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    for f in (1, 2):
        ep.command(1, f, 1, 0)
        ep.command(2, f, 0, 0)
    ep.command(3, 1, 0, 0)
    assert ep.config_write(0, 0x148, 3, 0, 2) == "error"
    assert ep.state[0] == 0 and ep.state[1] == 3 and ep.state[2] == 3
    assert ep.cause[1] == 5 and ep.cause[2] == 5 and ep.cfg.sriov_ctrl == 9
    assert ep.config_write(0, 0x04, 3, 6, 3) == "error"


# ----------------------------------------------------------------------------
# Commands and streams
# ----------------------------------------------------------------------------
@case
def commands():
    ep = Endpoint(Params("large"))
    assert ep.command(8, 0, 2, 0) == 4
    load_stream(ep, 2)
    assert ep.command(8, 0, 2, 0) == 0
    assert ep.command(8, 0, 2, 0) == 1
    assert ep.command(1, 3, 2, 0) == 0
    assert ep.command(1, 3, 2, 0) == 1
    assert ep.command(3, 3, 0, 0) == 1
    assert ep.command(2, 3, 0, 0) == 0 and ep.lockgen[3] == 1
    assert ep.command(3, 3, 0, 0) == 0
    assert ep.command(9, 0, 2, 0) == 1
    assert ep.command(10, 0, 2, 1) == 4
    assert ep.command(1, 64, 2, 0) == 2 and ep.command(8, 0, 16, 0) == 2
    assert ep.command(7, 0, 0, 0) == 2
    assert ep.command(6, 3, 0, 0) == 0 and ep.state[3] == 3 and ep.cause[3] == 6
    assert ep.command(5, 3, 0, 0) == 0 and ep.state[3] == 0 and not ep.bound[3]
    assert ep.command(6, 4, 0, 0) == 1
    assert ep.command(9, 0, 2, 0) == 0 and not ep.active[2] and not ep.keys


@case
def binding_from_lock():
    ep = Endpoint(Params("large"))
    load_stream(ep, 2)
    ep.command(8, 0, 2, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        ep.config_write(0, off, be, val, 2)
    assert ep.command(1, 0, 2, 0) == 0
    assert ep.protection(0) is None and not ep.bound[0]
    value, mask = ep.if_status(0)
    assert value & 0x7 == 0 and mask & 0x4
    assert ep.command(6, 0, 0, 0) == 1
    read = tlps.cfg_read(0x0100, 0x0200, 0x00, 3)
    assert ep.receive(tlps.pack(read)).completion_stream is None
    assert ep.command(1, 0, 2, 0) == 1
    assert ep.command(2, 0, 0, 0) == 0
    assert ep.protection(0) == 2 and ep.if_status(0)[0] & 0xF07 == 0x205
    assert ep.receive(tlps.pack(read)).completion_stream == 2
    assert ep.command(4, 0, 0, 0) == 0
    assert ep.protection(0) is None and ep.command(2, 0, 0, 0) == 1
    assert ep.command(1, 0, 2, 0) == 0 and ep.command(9, 0, 2, 0) == 0
    assert ep.command(2, 0, 0, 0) == 1


@case
def flr_in_error():
    ep = Endpoint(Params("small"))
    load_stream(ep, 1)
    ep.command(8, 0, 1, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    ep.config_write(2, 0x04, 3, 4, 2)
    ep.config_write(2, 0x48, 1, 0x2919, 2)
    for op in (1, 2, 3):
        ep.command(op, 2, 1, 0)
    assert ep.command(6, 2, 0, 0) == 0 and ep.state[2] == 3
    assert ep.config_write(2, 0x48, 3, 0xA910, 2) == "flr in error"
    fn = ep.cfg.funcs[2]
    assert fn.command == 0 and fn.devctl == 0x2910
    assert ep.state[2] == 3 and ep.cause[2] == 6 and ep.fence[2] and ep.bound[2]
    assert ep.protection(2) == 1 and not ep.flr_pending[2]
    assert ep.cfg.sriov_ctrl == 9


@case
def pf_reset_and_vf_lock():
    ep = Endpoint(Params("small"))
    load_stream(ep, 1)
    ep.command(8, 0, 1, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    for op in (1, 2, 3):
        ep.command(op, 1, 1, 0)
    ep.command(1, 3, 1, 0)
    assert ep.config_write(0, 0x48, 3, 0xA910, 2) == "allow"
    assert ep.state[1] == 3 and ep.cause[1] == 5 and ep.flr_pending[0]
    assert ep.command(2, 3, 0, 0) == 1 and ep.state[3] == 0
    # a VF that is live when the reset takes effect goes to ERROR first
    ep.state[3], ep.bound[3] = 2, True
    ep.flr_done(0)
    assert ep.state[3] == 3 and ep.cause[3] == 5
    assert not ep.flr_pending[0] and ep.cfg.sriov_ctrl == 0 and ep.cfg.funcs[0].command == 0
    # every VF loses its stream, and those in ERROR keep ERROR and the fence
    assert not any(ep.assigned[1:]) and not any(ep.bound[1:])
    assert ep.state[1] == 3 and ep.fence[1] and ep.if_status(1)[0] & 0x4 == 0


@case
def vf_enable_clear_ends_assignment():
    ep = Endpoint(Params("small"))
    load_stream(ep, 1)
    ep.command(8, 0, 1, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    ep.command(1, 2, 1, 0)
    assert ep.assigned[2]
    assert ep.config_write(0, 0x148, 3, 8, 2) == "allow"
    assert not ep.assigned[2] and ep.command(2, 2, 0, 0) == 1


@case
def zeroize_when_it_reaches_the_design():
    ep = Endpoint(Params("small"))
    load_stream(ep, 1)
    ep.command(8, 0, 1, 0)
    key = ep.key(TX, 1, 0, 0)
    assert ep.command(11, 0, 0, 0) == 0 and ep.key(RX, 1, 0, 0) is not None
    ep.zeroize()
    assert ep.key(RX, 1, 0, 0) is None and ep.retired[(1, 0, 0)] == key
    assert ep.stream_status(1) & 0x3F3F00 == 0


@case
def reset_bus_counts_as_captured():
    ep = Endpoint(Params("small"))
    load_stream(ep, 0)
    ep.command(8, 0, 0, 0)
    for op in (1, 2):
        ep.command(op, 0, 0, 0)
    assert ep.config_write(0, 0x04, 3, 0, 3) == "error"
    assert ep.state[0] == 3 and ep.cause[0] == 1 and ep.cfg.bus == 0


@case
def counter_advances_before_tag():
    ep = Endpoint(Params("large"))
    key = bytes(range(32))
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, 0, sub, 0, key, 7)
    ep.command(8, 0, 0, 0)
    write = tlps.mem_write(0, 0x80000100, bytes(4))
    sealed = bytearray(wire.seal(key, 0, 0, 0, 7, tlps.header_bytes(write), bytes(4)))
    sealed[-1] ^= 1
    disp = ep.receive(bytes(sealed))
    assert disp.stream_fail == (0, 1) and ep.rx_next[(0, 0, 0)] == 8


@case
def receive_dispositions():
    ep = Endpoint(Params("large"))
    env_keys = bytes(32)
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, 1, sub, 0, env_keys, 10)
    ep.command(8, 0, 1, 0)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        ep.config_write(0, off, be, val, 2)
    clear = tlps.pack(tlps.mem_write(0, 0x80000100, bytes(8)))
    assert ep.receive(clear).action == "deliver"
    read = tlps.mem_read(0, 0x80000100, 8, 5)
    sealed = wire.seal(env_keys, 1, 1, 0, 10, tlps.header_bytes(read), b"")
    disp = ep.receive(sealed)
    assert disp.action == "ur" and disp.completion.status == tlps.CPL_UR
    assert ep.rx_next[(1, 1, 0)] == 11
    ep.command(1, 0, 1, 0)
    ep.command(2, 0, 0, 0)
    ep.command(3, 0, 0, 0)
    assert ep.receive(clear).action == "drop"
    write = tlps.mem_write(0, 0x80000100, bytes(8))
    sealed = wire.seal(env_keys, 1, 0, 0, 10, tlps.header_bytes(write), bytes(8))
    assert ep.receive(sealed).action == "deliver"
    sealed = wire.seal(env_keys, 1, 0, 0, 11, tlps.header_bytes(write), bytes(8), discard=1)
    disp = ep.receive(sealed)
    assert disp.action == "drop" and disp.counted_discard and ep.discard_count == 1
    sealed = wire.seal(env_keys, 1, 0, 1, 0, tlps.header_bytes(write), bytes(8))
    disp = ep.receive(sealed)
    assert disp.stream_fail == (1, 5) and ep.failed[1] and ep.state[0] == 3
    assert ep.cause[0] == 3


@case
def counter_mismatch_and_exhaustion():
    ep = Endpoint(Params("large"))
    key = bytes(range(32))
    for direction in (RX, TX):
        for sub in range(3):
            ep.key_load(direction, 0, sub, 0, key, wire.CTR_MAX)
    ep.command(8, 0, 0, 0)
    ep.cfg.apply(0, 0x10, 0xF, 0x80000000)
    ep.cfg.apply(0, 0x04, 0x3, 0x6)
    write = tlps.mem_write(0, 0x80000100, bytes(4))
    first = wire.seal(key, 0, 0, 0, wire.CTR_MAX, tlps.header_bytes(write), bytes(4))
    assert ep.receive(first).action == "drop"
    assert ep.rx_next[(0, 0, 0)] == "exhausted"
    second = wire.seal(key, 0, 0, 0, 0, tlps.header_bytes(write), bytes(4))
    assert ep.receive(second).stream_fail == (0, 3)
    ep2 = Endpoint(Params("large"))
    for direction in (RX, TX):
        for sub in range(3):
            ep2.key_load(direction, 0, sub, 0, key, 5)
    ep2.command(8, 0, 0, 0)
    wrong = wire.seal(key, 0, 0, 0, 6, tlps.header_bytes(write), bytes(4))
    assert ep2.receive(wrong).stream_fail == (0, 2)


# ----------------------------------------------------------------------------
# MMIO shapes and completions
# ----------------------------------------------------------------------------
@case
def mmio_shapes():
    addr, beats = mmio_write_burst(0x104, 2, 0xE, 0x3, bytes(range(8)))
    assert addr == 0x104 and len(beats) == 2
    assert sorted(beats[0]) == [5, 6, 7] and sorted(beats[1]) == [0, 1]
    addr, beats = mmio_write_burst(0x100, 1, 0, 0, bytes(4))
    assert len(beats) == 1 and beats[0] == {}
    read = tlps.mem_read(0, 0x1038, 16, 3)
    reads, blocks = mmio_read_plan(0x38, read)
    assert reads == [(0x38, 1), (0x40, 1)]
    assert [b["byte_count"] for b in blocks] == [16, 8]
    assert [b["lower"] for b in blocks] == [0x38, 0x40]
    read = tlps.mem_read(0, 0x1002, 3, 4)
    reads, blocks = mmio_read_plan(0x00, read)
    assert blocks[0]["byte_count"] == 3 and blocks[0]["lower"] == 2


@case
def mmio_read_sizes():
    # 4 KiB read: one 8-beat burst and one completion per 64-byte block
    read = tlps.mem_read(0, 0x80002000, 4096, 3)
    assert read.length == 1024 and tlps.pack(read)[3] == 0
    reads, blocks = mmio_read_plan(0x2000, read)
    assert reads == [(0x2000 + 64 * n, 8) for n in range(64)]
    assert [b["byte_count"] for b in blocks] == [4096 - 64 * n for n in range(64)]

    # no enabled byte: one beat of its DW, byte count 1
    env = Environment(Params("large"), 3)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    data = env.mem_read(0, 0x104, 4, fbe=0)
    assert data[7] == 0 and data[3] == 1
    env.submit(data)
    entry = env.mmio_reads[0]
    assert (entry["addr"], entry["beats"]) == (0x104, 1)
    assert env.pending[data[6]]["disp"].read_blocks[0]["byte_count"] == 1

    # the tag of that read is skipped when the tags wrap
    env.next_tag = data[6]
    assert env.alloc_tag() == (data[6] + 1) & 0xFF


@case
def credits_of_tlps():
    assert tlps.credits(tlps.mem_write(0, 0x100, bytes(68))) == \
        {"ph": 1, "pd": 5, "nph": 0, "npd": 0}
    assert tlps.credits(tlps.cfg_write(0, 0x200, 0x10, 0xF, 1, 0))["npd"] == 1
    assert tlps.credits(tlps.mem_read(0, 0x100, 512, 0)) == \
        {"ph": 0, "pd": 0, "nph": 1, "npd": 0}


# ----------------------------------------------------------------------------
# Scoreboard
# ----------------------------------------------------------------------------
@case
def transmit_scoreboard():
    env = Environment(Params("large"), 5)
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 4, sub, 0, 0x20)
            env.key_loaded(direction, 4, sub, 0)
    env.ep.command(8, 0, 4, 0)
    key = env.ep.key(TX, 4, 0, 0)
    env.dma_write(1, 0, 0x4000, 1, 6, 1, bytes(64))
    env.ep.cfg.apply(0, 0x04, 3, 6)
    env.dma_writes.clear()
    env.dma_order.clear()
    env.dma_write(1, 0, 0x4000, 1, 6, 1, bytes(64))
    env.ep.command(1, 0, 4, 0)
    env.dma_order["w"][0]["protection"] = 4
    tlp = tlps.mem_write(0, 0x4000, bytes(64))
    tlp.requester_id = tlps._id(0)
    env.tx_tlp(wire.seal(key, 4, 0, 0, 0x20, tlps.header_bytes(tlp), bytes(64)), 10)
    assert env.failed == 0, env.failed
    saved, sys.stdout = sys.stdout, io.StringIO()
    try:
        env.tx_tlp(wire.seal(key, 4, 0, 0, 0x20, tlps.header_bytes(tlp), bytes(64)), 12)
    finally:
        sys.stdout = saved
    assert env.failed >= 1


def split_read(cuts, build="large"):
    env = Environment(Params(build), 7)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    env.cpl_cuts = cuts
    env.dma_read(3, 0, 0x4000, 256 // env.p.bus_bytes)
    env.tx_mrd(tlps.mem_read(0, 0x4000, 256, 5), 0, None, 10)
    results = []
    while env.host_cpl:
        data = env.host_cpl_pop()
        env.submit(data)
        results.append(env.sent[env.next_id - 1]["disp"])
    return env, results


@case
def completion_boundary():
    env, results = split_read([64, 128, 192])
    assert [len(d.tlp.data) for d in results] == [64] * 4
    assert all(d.accepted for d in results)
    assert not env.dma_mrd_by_tag[5][1]["failed"]
    assert env.ep.cfg.aer[0].status == 0
    env, results = split_read([192])
    assert [d.accepted for d in results] == [True, True]
    for cuts in ([100], [64, 100], [4]):
        env, results = split_read(cuts)
        broken = len(cuts) - 1
        assert [d.accepted for d in results[:broken + 1]] == [True] * broken + [False], cuts
        assert results[broken].reason == "unexpected completion"
        assert all(d.reason == "after failure" for d in results[broken + 1:])
        mrd = env.dma_mrd_by_tag[5][1]
        assert mrd["failed"] and mrd["got"] == 256 and not env.host_cpl
        assert env.ep.cfg.aer[0].status == 1 << 16
        env.r_done(mrd)
        assert 5 not in env.dma_mrd_by_tag and env.failed_retired == {5}


@case
def failed_read_keeps_its_tag():
    env = Environment(Params("large"), 7)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    env.cpl_cuts = [100]
    env.dma_read(3, 0, 0x4000, 4)
    env.tx_mrd(tlps.mem_read(0, 0x4000, 256, 5), 0, None, 10)
    env.submit(env.host_cpl_pop())
    mrd = env.dma_mrd_by_tag[5][1]
    # R beats of the failed read leave before the rest arrives
    env.r_done(mrd)
    assert 5 in env.dma_mrd_by_tag and mrd["got"] == 100
    # a completion that disagrees with the bytes expected counts for nothing
    rest = env.host_cpl[5][0]["tlp"]
    wrong = tlps.completion(rest.completer_id, rest.requester_id, 5, tlps.CPL_SC, 64, 0x40,
                            bytes(64))
    env.submit(tlps.pack(wrong))
    assert mrd["got"] == 100 and env.ep.cfg.aer[0].status == 1 << 16
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
    assert 5 not in env.dma_mrd_by_tag and env.failed_retired == {5}
    assert env.failed_retirements == 1
    # after retirement the tag is unknown again
    env.submit(tlps.pack(wrong))
    assert env.ep.cfg.aer[0].pointer == 16 and env.sent[env.next_id - 1]["disp"].reason \
        == "unexpected completion"
    env.dma_read(4, 0, 0x8000, 1)
    env.tx_mrd(tlps.mem_read(0, 0x8000, 64, 5), 0, None, 20)
    assert env.failed_reused == {5} and env.failed == 0


def one_read(build="large", stream=None):
    """Environment with one 256-byte DMA read of the PF outstanding as tag 5."""
    env = Environment(Params(build), 9)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    env.force_rcb = 64
    env.dma_read(3, 0, 0x4000, 256 // env.p.bus_bytes)
    env.tx_mrd(tlps.mem_read(0, 0x4000, 256, 5), 0, stream, 10)
    return env, env.dma_mrd_by_tag[5][1]


@case
def completion_status_rules():
    # CRS naming the read: unexpected, and the read fails and ends
    env, mrd = one_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CRS))
    disp = env.sent[0]["disp"]
    assert not disp.accepted and mrd["failed"] and mrd["ended"]
    record = env.ep.cfg.aer[0]
    assert record.status == 1 << 16 and record.header[1] >> 13 & 7 == tlps.CPL_CRS
    env.r_done(mrd)
    assert 5 not in env.dma_mrd_by_tag and not env.failed_retired

    # reserved status: handled as UR, logged nowhere, header keeps the status
    env, mrd = one_read()
    data = env.host_cpl_take(5, status=tlps.CPL_UR)
    env.submit(tlps.with_status(data, 0, 5))
    assert env.sent[0]["disp"].accepted and mrd["failed"] and mrd["ended"]
    assert env.ep.cfg.aer[0].status == 0
    assert env.ep.cfg.funcs[0].status_err & aer.REC_MASTER_ABORT
    env, mrd = one_read()
    other = tlps.completion(0x0200, 0x0200, 0x33, tlps.CPL_UR, 4, 0)
    env.submit(tlps.with_status(tlps.pack(other), 0, 7))
    assert env.ep.cfg.aer[0].header[1] >> 13 & 7 == 7

    # poisoned: logged as poisoned, not by status, bytes count
    env, mrd = one_read()
    item = env.host_cpl[5].pop(0)
    item["tlp"].ep = 1
    env.submit(env.protect(item["tlp"], None))
    assert env.sent[0]["disp"].accepted and mrd["failed"] and mrd["got"] == 64
    assert env.ep.cfg.aer[0].status == 1 << aer.POISON
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
    assert mrd["got"] == 256 and env.ep.cfg.aer[0].status == 1 << aer.POISON


def read_behind_a_write(attrs):
    """A 256-byte read whose four completions, with the given attributes,
    arrive after a posted write whose B has not returned. Returns the failures
    of releasing its data then, and the environment."""
    env, mrd = one_read()
    env.submit(env.mem_write(0, 0x100, bytes(8)))
    for item, attr in zip(env.host_cpl[5], attrs):
        item["tlp"].attr = attr
    while env.host_cpl:
        env.submit(env.host_cpl_pop())

    def release():
        for beat in range(4):
            data = int.from_bytes(mrd["data"][64 * beat:64 * beat + 64], "little")
            env.dma_r(3, data, 0, beat == 3)
    quiet(release)
    return env.failed, env


@case
def relaxed_ordering_of_each_completion():
    # a strict completion keeps its read behind the write, whatever follows it
    failed, env = read_behind_a_write((0, 2, 2, 2))
    assert failed >= 1 and env.ordering_counts[3:] == [1, 1]
    assert read_behind_a_write((2, 2, 2, 0))[0] >= 1
    # ID-based Ordering alone does not lift the wait
    assert read_behind_a_write((2, 4, 2, 2))[0] >= 1
    failed, env = read_behind_a_write((2, 6, 3, 2))
    assert failed == 0 and env.ordering_counts == [4, 4, 1, 0, 1]
    # completions drawn by the host mix the bits within one read
    env = Environment(Params("large"), 21)
    mixed = 0
    for tag in range(64):
        env.queue_host_completions(tlps.mem_read(0, 0x4000, 512, tag), {
            "addr": 0x4000, "len": 512, "data": bytes(512)}, 0, None)
        bits = {int(item["tlp"].attr) & 2 for item in env.host_cpl[tag]}
        mixed += len(bits) == 2
    assert mixed > 16, mixed


@case
def other_types_and_messages():
    env = Environment(Params("large"), 3)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    ep = env.ep
    io = tlps.pack(tlps.request(TlpType.IO_READ, 0, 0x1000, 7))
    disp = ep.receive(io)
    assert disp.action == "ur" and disp.completion.byte_count == 4
    assert disp.credits == {"ph": 0, "pd": 0, "nph": 1, "npd": 0}
    assert ep.cfg.aer[0].status == 1 << aer.UNSUP
    locked = tlps.pack(tlps.request(TlpType.MEM_READ_LOCKED, 0, 0x80000106, 8, fbe=0xC))
    disp = ep.receive(locked)
    assert disp.completion.byte_count == 2 and disp.completion.lower_address == 0x06
    atomic = tlps.pack(tlps.request(TlpType.FETCH_ADD, 0, 0x80000100, 9, bytes(8), fbe=0))
    assert ep.receive(atomic).credits["npd"] == 1
    vendor = tlps.message(0, tlps.MSG_VENDOR_1)
    disp = ep.receive(vendor)
    assert disp.action == "drop" and disp.credits["ph"] == 1
    ep.cfg.aer[0].status = 0
    ep.receive(vendor)
    assert ep.cfg.aer[0].status == 0
    ep.receive(tlps.message(0, 0x19))
    assert ep.cfg.aer[0].status == 1 << aer.UNSUP
    cpllk = tlps.completion(0x0200, 0x0200, 4, tlps.CPL_SC, 4, 0)
    cpllk.fmt_type = TlpType.CPL_LOCKED
    disp = env.submit(tlps.pack(cpllk))
    assert ep.cfg.aer[0].status & 1 << aer.UNX_COMP
    assert env.sent[0]["disp"].credits == {"ph": 0, "pd": 0, "nph": 0, "npd": 0}

    # a message on a stream passes the stream checks first
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 1, sub, 0, 0x40)
            env.key_loaded(direction, 1, sub, 0)
    assert ep.command(8, 0, 1, 0) == 0
    message = tlps.message(0, 0x19)
    sealed = env.protect_raw(message[:16], b"", 1, 0)
    ep.cfg.aer[0].status = 0
    assert ep.receive(sealed).reason == "msg" and ep.rx_next[(1, 0, 0)] == 0x41
    assert ep.cfg.aer[0].status == 1 << aer.UNSUP


@case
def waits_end_when_the_design_says():
    ep = Endpoint(Params("large"))
    load_stream(ep, 2)
    ep.command(8, 0, 2, 0)
    ep.command(1, 3, 2, 0)
    assert ep.command(2, 3, 0, 0, defer=True) == 0
    assert ep.state[3] == 0 and not ep.bound[3] and ep.lockgen[3] == 0
    assert ep.finish_wait() == 0 and ep.state[3] == 1 and ep.bound[3]
    ep.command(3, 3, 0, 0)
    assert ep.command(4, 3, 0, 0, defer=True) == 0
    assert ep.state[3] == 2 and ep.fence[3] and ep.protection(3) == 2
    assert ep.finish_wait() == 0 and ep.state[3] == 0 and not ep.fence[3]
    # ERROR during the wait ends it with BAD_STATE
    ep.command(1, 3, 2, 0)
    ep.command(2, 3, 0, 0)
    assert ep.command(5, 3, 0, 0, defer=True) == 0 and ep.fence[3]
    ep.command(6, 3, 0, 0)
    assert ep.finish_wait() == 1 and ep.state[3] == 3
    assert ep.command(5, 3, 0, 0, defer=True) == 0 and ep.state[3] == 3
    assert ep.finish_wait() == 0 and ep.state[3] == 0


@case
def completion_after_fencing_write():
    # The router holds a completion behind the write that sends its function
    # to ERROR, so in link order it meets the fence: no log, its bytes count.
    env, mrd = one_read("small")
    load = env.ep
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 0, sub, 0, 0x10)
            env.key_loaded(direction, 0, sub, 0)
    load.command(8, 0, 0, 0)
    load.command(1, 0, 0, 0)
    load.command(2, 0, 0, 0)
    mrd["protection"] = None
    env.submit(env.cfg_write(0, 0x10, 0xF, 0x70000000))
    assert load.state[0] == 3
    env.submit(env.host_cpl_pop())
    disp = env.sent[env.next_id - 1]["disp"]
    assert disp.reason == "fenced" and mrd["got"] == 64
    assert not load.cfg.aer[0].status


def quiet(action):
    """Run action with the model's error lines kept off the output."""
    saved, sys.stdout = sys.stdout, io.StringIO()
    try:
        return action()
    finally:
        sys.stdout = saved


def bound_read(build="large"):
    """The PF in RUN on stream 1, with stream 2 active and a 256-byte DMA read
    outstanding as tag 5 on stream 1."""
    env = Environment(Params(build), 11)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    for s in (1, 2):
        for direction in (RX, TX):
            for sub in range(3):
                env.make_key(direction, s, sub, 0, 0x40)
                env.key_loaded(direction, s, sub, 0)
        assert env.ep.command(8, 0, s, 0) == 0
    for op in (1, 2, 3):
        assert env.ep.command(op, 0, 1, 0) == 0
    env.force_rcb = 64
    env.dma_read(3, 0, 0x4000, 256 // env.p.bus_bytes)
    env.tx_mrd(tlps.mem_read(0, 0x4000, 256, 5), 0, 1, 10)
    return env, env.dma_mrd_by_tag[5][1]


def last_disp(env):
    return env.sent[env.next_id - 1]["disp"]


@case
def crs_on_a_stream():
    # CRS on the read's stream: unexpected once its tag verifies, read ended
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CRS))
    assert not last_disp(env).accepted and mrd["failed"] and mrd["ended"]
    assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP
    assert env.ep.state[0] == 2

    # CRS whose tag fails: only the stream failure is logged
    env, mrd = bound_read()
    data = env.host_cpl_take(5, status=tlps.CPL_CRS)
    env.submit(data[:-1] + bytes([data[-1] ^ 1]))
    assert env.ep.cfg.aer[0].status == 1 << aer.IDE
    assert env.ep.failed[1] and env.ep.state[0] == 3 and mrd["failed"]

    # clear CRS aimed at the stream read: unexpected, and the read goes on
    env, mrd = bound_read()
    tlp = env.host_cpl[5][0]["tlp"]
    crs = tlps.completion(tlp.completer_id, tlp.requester_id, 5, tlps.CPL_CRS,
                          tlp.byte_count, tlp.lower_address)
    env.submit(tlps.pack(crs))
    assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP
    assert not mrd.get("failed") and not mrd.get("ended")
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
    assert mrd["got"] == 256 and env.failed == 0


@case
def reserved_status_and_poisoned_status():
    # a reserved status on the stream is a UR: no AER error, read ended
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, status=6))
    assert last_disp(env).accepted and mrd["failed"] and mrd["ended"]
    assert env.ep.cfg.aer[0].status == 0
    assert env.ep.cfg.funcs[0].status_err & aer.REC_MASTER_ABORT
    assert not env.ep.cfg.funcs[0].status_err & aer.REC_TARGET_ABORT

    # a poisoned UR logs as poisoned only, and its status still ends the read
    env, mrd = one_read()
    tlp = env.host_cpl[5][0]["tlp"]
    ended = tlps.completion(tlp.completer_id, tlp.requester_id, 5, tlps.CPL_UR,
                            tlp.byte_count, tlp.lower_address)
    ended.ep = 1
    del env.host_cpl[5]
    env.submit(tlps.pack(ended))
    assert mrd["failed"] and mrd["ended"]
    assert env.ep.cfg.aer[0].status == 1 << aer.POISON
    assert not env.ep.cfg.funcs[0].status_err & aer.REC_MASTER_ABORT
    env.r_done(mrd)
    assert 5 not in env.dma_mrd_by_tag and not env.failed_retired


@case
def poisoned_off_the_completion_boundary():
    # a poisoned Successful Completion is still held to the 64-byte boundary
    env = Environment(Params("large"), 7)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    env.cpl_cuts = [100]
    env.dma_read(3, 0, 0x4000, 4)
    env.tx_mrd(tlps.mem_read(0, 0x4000, 256, 5), 0, None, 10)
    mrd = env.dma_mrd_by_tag[5][1]
    env.submit(env.host_cpl_take(5, poison=True))
    assert not last_disp(env).accepted and mrd["failed"] and mrd["got"] == 100
    assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP


@case
def error_status_off_the_bytes():
    # UR, CA or a reserved status off the bytes: taken by its status, read ended
    for status, count_off, lower_off, bit in ((tlps.CPL_UR, -4, 0, aer.REC_MASTER_ABORT),
                                              (tlps.CPL_CA, 0, 4, aer.REC_TARGET_ABORT),
                                              (5, 4, 0, aer.REC_MASTER_ABORT)):
        env, mrd = one_read()
        env.submit(env.host_cpl_take(5, status=status, count_off=count_off,
                                     lower_off=lower_off))
        assert last_disp(env).accepted and mrd["failed"] and mrd["ended"]
        assert env.ep.cfg.aer[0].status == 0 and env.ep.cfg.funcs[0].status_err == bit
        env.r_done(mrd)
        assert 5 not in env.dma_mrd_by_tag and not env.failed_retired

    # after a first completion, a UR with the byte count of the whole read
    env, mrd = one_read()
    env.submit(env.host_cpl_pop())
    env.submit(env.host_cpl_take(5, status=tlps.CPL_UR, count_off=64, lower_off=-64))
    assert mrd["failed"] and mrd["ended"] and mrd["got"] == 64
    assert env.ep.cfg.aer[0].status == 0

    # poisoned UR off the bytes: logged as poisoned, read ended
    env, mrd = one_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_UR, poison=True, lower_off=8))
    assert mrd["failed"] and mrd["ended"]
    assert env.ep.cfg.aer[0].status == 1 << aer.POISON
    assert not env.ep.cfg.funcs[0].status_err & aer.REC_MASTER_ABORT

    # CRS off the bytes on the read's stream: unexpected, read ended
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CRS, count_off=8))
    assert mrd["failed"] and mrd["ended"]
    assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP

    # on the stream the read ends only when the tag verifies
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CA, count_off=4))
    assert mrd["failed"] and mrd["ended"] and env.ep.state[0] == 2
    assert env.ep.cfg.funcs[0].status_err & aer.REC_TARGET_ABORT
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CA, count_off=4, copy=True, bad_tag=True))
    assert env.ep.cfg.aer[0].status == 1 << aer.IDE
    assert env.ep.failed[1] and mrd["failed"] and not mrd.get("ended")


@case
def error_status_after_a_failure():
    # after a break of the completion boundary any error status ends the read silently
    for count_off in (0, 8):
        env = Environment(Params("large"), 7)
        for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
            env.ep.config_write(0, off, be, val, 2)
        env.cpl_cuts = [32]
        env.dma_read(3, 0, 0x4000, 4)
        env.tx_mrd(tlps.mem_read(0, 0x4000, 256, 5), 0, None, 10)
        mrd = env.dma_mrd_by_tag[5][1]
        env.submit(env.host_cpl_take(5))
        assert mrd["failed"] and mrd["got"] == 32
        env.submit(env.host_cpl_take(5, status=tlps.CPL_CA, count_off=count_off))
        assert last_disp(env).reason == "after failure" and mrd["ended"]
        assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP
        assert not env.ep.cfg.funcs[0].status_err & aer.REC_TARGET_ABORT
        env.r_done(mrd)
        assert 5 not in env.dma_mrd_by_tag


def late_completions(env, statuses):
    """Completions of tag 5 sent after its read has ended: the host's first
    Successful Completion, then copies with each status or poisoned. Returns
    their dispositions."""
    sent = []
    env.submit(env.host_cpl_take(5))
    sent.append(last_disp(env))
    for status in statuses:
        if status == "poison":
            env.submit(env.host_cpl_take(5, poison=True, copy=True))
        else:
            env.submit(env.host_cpl_take(5, status=status, copy=True, count_off=-4))
        sent.append(last_disp(env))
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
        sent.append(last_disp(env))
    return sent


@case
def completions_after_the_read_ended():
    late = (tlps.CPL_CA, tlps.CPL_CRS, 6, "poison", tlps.CPL_UR)
    for stream, status, bit in ((None, tlps.CPL_UR, aer.REC_MASTER_ABORT),
                                (None, 5, aer.REC_MASTER_ABORT),
                                (1, tlps.CPL_CA, aer.REC_TARGET_ABORT),
                                (None, tlps.CPL_CRS, 0),
                                (1, tlps.CPL_CRS, 0)):
        env, mrd = bound_read() if stream else one_read()
        record, fn = env.ep.cfg.aer[0], env.ep.cfg.funcs[0]

        # the error status ends the read
        env.submit(env.host_cpl_take(5, status=status, copy=True))
        assert mrd["failed"] and mrd["ended"]
        unexpected = 1 << aer.UNX_COMP if status == tlps.CPL_CRS else 0
        assert record.status == unexpected and fn.status_err == bit
        logged = (list(record.header), fn.devsta_err)

        # later completions of the read are dropped without logging and count nothing
        for disp in late_completions(env, late):
            assert disp.reason == "after failure" and not disp.accepted
        assert record.status == unexpected and fn.status_err == bit and record.maybe == 0
        assert (record.header, fn.devsta_err) == logged and not env.ep.messages
        assert mrd.get("got", 0) == 0 and 5 in env.dma_mrd_by_tag
        if stream:
            assert not env.ep.failed[stream] and env.ep.state[0] == 2

        # once the R beats have left the tag is free, and the same tag is unexpected
        env.r_done(mrd)
        assert 5 not in env.dma_mrd_by_tag and not env.failed_retired
        again = env.last_taken["tlp"]
        for status_after in (None, tlps.CPL_UR):
            env.ep.cfg.aer[0] = record = aer.Aer(True)
            env.submit(env.protect(again, stream, status=status_after))
            assert last_disp(env).reason == "unexpected completion"
            header = tlps.header_bytes(again)
            if status_after is not None:
                header = tlps.with_status(header, 0, status_after)
            assert record.status == 1 << aer.UNX_COMP
            assert record.header == aer.header_log(header)
            assert fn.status_err == bit
        assert env.failed == 0


@case
def poisoned_off_the_bytes():
    # logged as poisoned, the read fails, and the host's own completions retire the tag
    env, mrd = one_read()
    env.submit(env.host_cpl_take(5, poison=True, copy=True, count_off=4))
    assert last_disp(env).accepted and mrd["failed"] and not mrd.get("ended")
    assert mrd.get("got", 0) == 0 and env.ep.cfg.aer[0].status == 1 << aer.POISON
    env.r_done(mrd)
    assert 5 in env.dma_mrd_by_tag
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
    assert 5 not in env.dma_mrd_by_tag and env.failed_retired == {5}
    assert env.ep.cfg.aer[0].status == 1 << aer.POISON

    # on the stream: the read fails at the tag verdict
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, poison=True, copy=True, lower_off=4))
    assert mrd["failed"] and env.ep.cfg.aer[0].status == 1 << aer.POISON


@case
def crs_off_the_protection():
    # on another active stream: unexpected, stream 2 moves on, the read goes on
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CRS, copy=True, stream=2))
    assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP
    assert env.ep.rx_next[(2, 2, 0)] == 0x41 and not env.ep.failed[2]
    assert not mrd.get("failed")
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
    assert mrd["got"] == 256 and env.failed == 0

    # CRS on a stream for a clear read
    env, mrd = one_read()
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 2, sub, 0, 0x40)
            env.key_loaded(direction, 2, sub, 0)
    assert env.ep.command(8, 0, 2, 0) == 0
    env.submit(env.host_cpl_take(5, status=tlps.CPL_CRS, copy=True, stream=2))
    assert env.ep.cfg.aer[0].status == 1 << aer.UNX_COMP and not mrd.get("failed")


@case
def block_error_lower_address():
    # the first enabled byte, or the DW address when none is enabled
    env = Environment(Params("large"), 3)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    for nbytes, fbe, count, lower in ((8, 0xC, 6, 0x46), (8, 0x8, 5, 0x47), (4, 0x0, 1, 0x44)):
        tlp = tlps.mem_read(0, 0x70000044, nbytes, 3)
        tlp.first_be = fbe
        disp = env.ep.receive(tlps.pack(tlp))
        assert disp.action == "ur"
        assert (disp.completion.byte_count, disp.completion.lower_address) == (count, lower)


@case
def cpllk_names_its_function():
    env = Environment(Params("large"), 5)
    ep = env.ep
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        assert ep.config_write(0, off, be, val, 2) == "allow"
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 1, sub, 0, 0x40)
            env.key_loaded(direction, 1, sub, 0)
    assert ep.command(8, 0, 1, 0) == 0

    # VF 2 logs it, the bus of the requester ID is not compared
    cpllk = tlps.completion(0x0100, 0x0702, 4, tlps.CPL_SC, 4, 0)
    cpllk.fmt_type = TlpType.CPL_LOCKED
    env.submit(tlps.pack(cpllk))
    assert ep.cfg.aer[2].status == 1 << aer.UNX_COMP and ep.cfg.aer[0].status == 0
    assert ep.cfg.aer[2].pointer == aer.UNX_COMP

    # a VF above NumVFs is no function, so the PF logs it
    cpllk.requester_id = tlps._id(0x0209)
    env.submit(tlps.pack(cpllk))
    assert ep.cfg.aer[0].status == 1 << aer.UNX_COMP

    # its disposition does not depend on the state: VF 3 in ERROR logs it
    for op in (1, 2, 3):
        assert ep.command(op, 3, 1, 0) == 0
    assert ep.command(6, 3, 0, 0) == 0 and ep.fence[3]
    ep.config_write(3, 0x48, 1, 0x2910 | 0x6, 2)
    env.submit(env.other_tlp("cpllk", 3, 1))
    assert ep.cfg.aer[3].status == 1 << aer.UNX_COMP and not ep.messages

    # on an inactive stream the router's error comes first
    env.submit(env.other_tlp("cpllk", 1, 5))
    assert ep.cfg.aer[1].status == 1 << aer.UNX_COMP | 1 << aer.IDE
    assert ep.cfg.aer[1].pointer == aer.UNX_COMP


@case
def stream_completion_routed_ahead_of_its_checks():
    # A completion from another stream with a failing tag: the router logs it
    # as unexpected first, and the read it aimed at does not fail.
    env, mrd = bound_read()
    item = env.host_cpl[5][0]
    forged = env.protect(item["tlp"], 2, bad_tag=True)
    env.submit(forged)
    record = env.ep.cfg.aer[0]
    assert record.status == 1 << aer.UNX_COMP | 1 << aer.IDE
    assert record.pointer == aer.UNX_COMP
    assert env.ep.failed[2] and not env.ep.failed[1] and env.ep.state[0] == 2
    assert not mrd.get("failed")
    while env.host_cpl:
        env.submit(env.host_cpl_pop())
    assert mrd["got"] == 256 and not mrd.get("failed")

    # the read's own completion with a failing tag: read failed, bytes arrived
    env, mrd = bound_read()
    env.submit(env.host_cpl_take(5, bad_tag=True))
    assert mrd["failed"] and mrd["got"] == 64
    assert env.ep.cfg.aer[0].status == 1 << aer.IDE


@case
def completion_timeout_rules():
    from spk_model import bridge
    # a timeout logs with a header of zero, and a late completion of the
    # orphaned tag is unexpected
    env, mrd = one_read()
    bridge.env = env
    env.submit(env.host_cpl_pop())
    stale = env.host_cpl[5][0]["tlp"]
    bridge._timeout(["0"])
    record = env.ep.cfg.aer[0]
    assert record.status == 1 << aer.COMP_TIME and record.header == [0, 0, 0, 0]
    assert mrd["failed"] and mrd["timed_out"]
    env.submit(tlps.pack(stale))
    assert last_disp(env).reason == "orphaned by timeout"
    assert record.status == 1 << aer.COMP_TIME | 1 << aer.UNX_COMP

    # a read that has already failed logs no timeout
    env, mrd = one_read()
    bridge.env = env
    env.submit(env.host_cpl_take(5, poison=True))
    bridge._timeout(["0"])
    assert env.ep.cfg.aer[0].status == 1 << aer.POISON and mrd["timed_out"]
    bridge.env = None


@case
def completion_beside_a_locked_write():
    # The hold applies to completions of the function that the write sends to
    # ERROR. One of another function, or after a write the filter allows, is
    # taken normally.
    env, mrd = one_read("small")
    ep = env.ep
    for off, be, val in ((0x150, 3, 4), (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 1, sub, 0, 0x10)
            env.key_loaded(direction, 1, sub, 0)
    ep.command(8, 0, 1, 0)
    for op in (1, 2):
        assert ep.command(op, 2, 1, 0) == 0
    env.submit(env.cfg_write(2, 0x48, 0x1, 0x2910 | 0x2))
    assert ep.state[2] == 1
    env.submit(env.host_cpl_pop())
    assert last_disp(env).accepted and mrd["got"] == 64
    env.submit(env.cfg_write(2, 0x04, 0x3, 0x4))
    assert ep.state[2] == 3 and ep.fence[2]
    env.submit(env.host_cpl_pop())
    assert last_disp(env).accepted and mrd["got"] == 128
    assert ep.cfg.aer[0].status == 0 and env.failed == 0


@case
def completion_beside_an_flr_write():
    # No hold behind Initiate FLR: up to 4 cycles after the write's last beat a
    # completion may still reach the unfenced function, so its error is free
    env, mrd = one_read()
    env.now = 50
    env.submit(env.cfg_write(0, 0x48, 0x2, 0x8000))
    assert env.ep.fence[0] and env.ep.flr_pending[0]
    env.submit(env.host_cpl_take(5, poison=True))
    assert last_disp(env).reason == "fenced" and env.ep.cfg.aer[0].unknown
    assert mrd["got"] == 64

    # from 5 cycles after that beat on the fence is certain
    env, mrd = one_read()
    env.now = 50
    ident, _ = env.submit(env.cfg_write(0, 0x48, 0x2, 0x8000))
    env.rx_done(ident, 60)
    env.now = 65
    env.submit(env.host_cpl_take(5, poison=True))
    record = env.ep.cfg.aer[0]
    assert last_disp(env).reason == "fenced" and not record.unknown and record.status == 0


@case
def lock_wait_ends_on_quiescence():
    from spk_model import bridge
    env = Environment(Params("large"), 13)
    bridge.env = env
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 1, sub, 0, 0x40)
            env.key_loaded(direction, 1, sub, 0)
    assert bridge._cmd(["8", "0", "1", "0"]) == "0"
    assert bridge._cmd(["1", "0", "1", "0"]) == "0"
    env.dma_read(3, 0, 0x4000, 1)

    # the read keeps LOCK waiting, and the function refuses both directions
    assert bridge._cmd(["2", "0", "0", "0"]) == "0"
    assert env.ep.state[0] == 0 and not env.ep.bound[0] and env.ep.lockgen[0] == 0
    env.submit(env.mem_write(0, 0x100, bytes(8)))
    assert last_disp(env).reason == "fenced or waiting"
    assert env.dma_read(4, 0, 0x8000, 1) == 2
    env.dma_r(4, 0, 2, 1)

    # ending the wait with the read unfinished is an error
    saved = env.ep.wait_cmd, env.waiting.copy(), env.wait_work
    assert quiet(lambda: bridge._cmd_done([])) == "0" and env.failed == 1
    env.ep.wait_cmd, env.waiting, env.wait_work = saved
    env.ep.state[0], env.ep.bound[0], env.ep.lockgen[0] = 0, False, 0
    env.failed = 0

    # once its completion and R beat are through, LOCK takes effect
    env.tx_mrd(tlps.mem_read(0, 0x4000, 64, 5), 0, None, 10)
    mrd = env.dma_mrd_by_tag[5][1]
    env.submit(env.host_cpl_pop())
    env.dma_r(3, int.from_bytes(mrd["data"], "little"), 0, 1)
    assert 5 not in env.dma_mrd_by_tag
    assert bridge._cmd_done([]) == "0" and env.failed == 0
    assert env.ep.state[0] == 1 and env.ep.bound[0] and env.ep.lockgen[0] == 1
    assert 0 not in env.waiting

    # STOP fences at once and drains, and its end clears an older fence limit
    assert bridge._cmd(["3", "0", "0", "0"]) == "0"
    env.fence_cycle[0] = 5
    assert bridge._cmd(["4", "0", "0", "0"]) == "0"
    assert env.ep.fence[0] and env.ep.state[0] == 2 and env.ep.protection(0) == 1
    assert bridge._cmd_done([]) == "0" and env.failed == 0
    assert env.ep.state[0] == 0 and not env.ep.fence[0] and 0 not in env.fence_cycle
    bridge.env = None


def locked_with(owe):
    """LOCK of the PF on stream 1 issued at cycle 10 after owe(env) has
    requested a TLP of it, and ended at cycle 50."""
    from spk_model import bridge
    env = Environment(Params("large"), 17)
    bridge.env = env
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 1, sub, 0, 0x40)
            env.key_loaded(direction, 1, sub, 0)
    bridge._cmd(["8", "0", "1", "0"])
    bridge._cmd(["1", "0", "1", "0"])
    owed = owe(env)
    env.now = 10
    assert bridge._cmd(["2", "0", "0", "0"]) == "0"
    env.now = 50
    assert bridge._cmd_done([]) == "0" and env.ep.bound[0]
    bridge.env = None
    return env, owed


def owe_memory_read(env):
    ident, _ = env.submit(env.mem_read(0, 0x100, 8, poison=True))
    env.rx_done(ident, 5)
    return env.sent[ident]["disp"].completion


def owe_config_read(env):
    ident, _ = env.submit(env.cfg_read(0, 0))
    env.rx_done(ident, 5)
    return env.sent[ident]["disp"].completion


@case
def quiescence_of_transmit_and_msix():
    # the UR of a memory read taken before LOCK leaves by the cycle of its end
    env, cpl = locked_with(owe_memory_read)
    env.tx_tlp(tlps.pack(cpl), 48)
    env.now = 60
    assert not env.idle() and env.failed == 0

    # one cycle later it was still queued at the end
    env, cpl = locked_with(owe_memory_read)
    env.now = 51
    quiet(lambda: env.tx_tlp(tlps.pack(cpl), 48))
    assert env.failed == 1 and not env.pending

    # a read whose last beat was not yet taken is not owed
    env, cpl = locked_with(lambda env: env.sent[env.submit(env.mem_read(0, 0x100, 8,
                                                                        poison=True))[0]]
                           ["disp"].completion)
    env.now = 51
    env.tx_tlp(tlps.pack(cpl), 48)
    assert env.failed == 0

    # an interrupt MWr decided before LOCK must leave before its end
    def owe_interrupt(env):
        env.ep.cfg.funcs[0].msix_ctrl |= 0x8000
        env.ep.cfg.msix[0].entries[3] = [0xFEE00000, 0, 0x33, 0]
        from spk_model import bridge
        assert bridge._msix(["0", "3"]) == "send"
    env, _ = locked_with(owe_interrupt)
    env.now = 51
    assert quiet(env.idle) and env.failed == 1

    # a fenced one may be dropped, but may not leave after the end
    def owe_fenced_interrupt(env):
        owe_interrupt(env)
        env.ep.msix_out[0]["optional"] = True
    env, _ = locked_with(owe_fenced_interrupt)
    env.now = 51
    assert env.idle() == [] and env.failed == 0
    mwr = tlps.mem_write(0x0200, 0xFEE00000, (0x33).to_bytes(4, "little"))
    key = env.ep.key(TX, 1, 0, 0)
    quiet(lambda: env.tx_tlp(wire.seal(key, 1, 0, 0, 0x40, tlps.header_bytes(mwr),
                                       bytes(mwr.data)), 52))
    assert env.failed >= 1


# ----------------------------------------------------------------------------
# Requests held across LOCK, STOP and UNLOCK
# ----------------------------------------------------------------------------
def racing_pf(build="large"):
    """The PF with BAR0, memory and bus master enabled, and assigned to stream
    1, whose keys are loaded in both directions. Commands go through the bridge."""
    from spk_model import bridge
    env = Environment(Params(build), 19)
    bridge.env = env
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    for direction in (RX, TX):
        for sub in range(3):
            env.make_key(direction, 1, sub, 0, 0x40)
            env.key_loaded(direction, 1, sub, 0)
    bridge._cmd(["8", "0", "1", "0"])
    bridge._cmd(["1", "0", "1", "0"])
    return env, bridge


def running_pf():
    env, bridge = racing_pf()
    bridge._cmd(["2", "0", "0", "0"])
    bridge._cmd_done([])
    bridge._cmd(["3", "0", "0", "0"])
    return env, bridge


def leaving(env, tlp, stream=None):
    """Wire bytes of a TLP at m_tx, sealed with the next counter of its
    sub-stream when it leaves on a stream."""
    if stream is None:
        return tlps.pack(tlp)
    sub = tlps.sub_stream(tlp)
    key_set = env.ep.tx_set[stream]
    gen = env.tx_gens[(stream, sub, key_set)][-1]
    payload = bytes(tlp.data) if tlp.has_data() else b""
    return wire.seal(gen["key"], stream, sub, key_set, gen["next"], tlps.header_bytes(tlp),
                     payload)


def racing_write(env, bridge, offset, be, value, op="2"):
    """A configuration write of the PF sent while its command waits."""
    env.now = 10
    assert bridge._cmd([op, "0", "0", "0"]) == "0"
    env.now = 12
    ident, _ = env.submit(env.cfg_write(0, offset, be, value))
    env.rx_done(ident, 14)
    return env.sent[ident]["disp"]


def devctl(env):
    return env.ep.cfg.read(0, 0x48, env.ep.if_info(0))[0] & 0x7FFF


@case
def config_write_decided_before_lock():
    env, bridge = racing_pf()
    disp = racing_write(env, bridge, 0x48, 0x3, 0x2810)
    assert disp.reason == "allow" and devctl(env) == 0x2810
    env.now = 30
    assert bridge._cmd_done([]) == "0"
    env.tx_tlp(leaving(env, disp.completion), 40)
    assert env.failed == 0 and env.ep.state[0] == 1 and devctl(env) == 0x2810
    assert not env.pending and not env.idle()


@case
def config_write_held_by_lock():
    # The write's completion on the stream shows that it was held and so
    # filtered as locked, which sends the PF to ERROR and changes nothing
    env, bridge = racing_pf()
    disp = racing_write(env, bridge, 0x48, 0x3, 0x2810)
    env.now = 30
    assert bridge._cmd_done([]) == "0" and env.ep.state[0] == 1
    env.tx_tlp(leaving(env, disp.completion, 1), 40)
    assert env.failed == 0 and env.ep.state[0] == 3 and env.ep.cause[0] == 1
    assert env.ep.fence[0] and env.ep.bound[0] and devctl(env) == 0x2910
    assert not env.pending and not env.idle()
    assert [e for e in env.ep.events if e[0] == "error"] == [("error", 0, 1)]


@case
def held_write_seen_before_the_command_end():
    # The design ended LOCK before the testbench saw busy fall
    env, bridge = racing_pf()
    disp = racing_write(env, bridge, 0x48, 0x3, 0x2810)
    env.now = 25
    env.tx_tlp(leaving(env, disp.completion, 1), 25)
    assert env.failed == 0 and env.ep.wait_cmd is None and env.ep.lockgen[0] == 1
    assert env.ep.state[0] == 3 and 0 not in env.waiting
    env.now = 30
    assert bridge._cmd_done([]) == "0" and env.ep.state[0] == 3 and env.failed == 0


@case
def held_request_changed_since_is_an_error():
    # The model cannot take back a decision whose fields changed again since
    env, bridge = racing_pf()
    disp = racing_write(env, bridge, 0x48, 0x3, 0x2810)
    env.ep.cfg.funcs[0].devctl = 0x2830
    quiet(lambda: env.tx_tlp(leaving(env, disp.completion, 1), 25))
    assert env.failed >= 1


@case
def config_read_never_held():
    # A read of the security capability while LOCK waits races nothing. Served
    # after the end it shows the locked state, and it leaves on the stream or
    # clear, but it does not end the command in the model.
    env, bridge = racing_pf()
    bridge._cmd(["2", "0", "0", "0"])
    ident, _ = env.submit(env.cfg_read(0, 0x94))
    disp = env.sent[ident]["disp"]
    assert "race" not in env.sent[ident]
    entry = env.pending[disp.tlp.tag]
    values = [int.from_bytes(bytes(c["expect"].data), "little") for c in entry["candidates"]]
    assert values == [0, 1 | 1 << 2 | 1 << 8]
    env.tx_tlp(leaving(env, entry["candidates"][1]["expect"]), 30)
    assert env.failed == 0 and env.ep.wait_cmd is not None and 0 in env.waiting
    assert bridge._cmd_done(["0"]) == "0" and env.failed == 0 and env.ep.state[0] == 1

    # as decided, on the stream that LOCK brings
    env, bridge = racing_pf()
    bridge._cmd(["2", "0", "0", "0"])
    ident, _ = env.submit(env.cfg_read(0, 0x94))
    env.tx_tlp(leaving(env, env.sent[ident]["disp"].completion, 1), 30)
    assert env.failed == 0 and env.ep.wait_cmd is not None
    assert bridge._cmd_done(["0"]) == "0" and env.failed == 0 and not env.pending


@case
def requests_outside_the_window_do_not_race():
    env, bridge = racing_pf()
    early, _ = env.submit(env.mem_read(0, 0x100, 8))
    bridge._cmd(["2", "0", "0", "0"])
    # a posted write is refused alike under both states
    posted, _ = env.submit(env.mem_write(0, 0x100, bytes(8)))
    bridge._cmd_done([])
    late, _ = env.submit(env.cfg_read(0, 0x48))
    assert not any("race" in env.sent[i] for i in (early, posted, late))
    assert env.sent[early]["disp"].action == "deliver"
    assert env.sent[late]["disp"].completion_stream == 1


@case
def read_refused_by_lock_either_way():
    # Both reads get UR, clear while LOCK waits and on the stream once held.
    # The second one held settles nothing of the first.
    env, bridge = racing_pf()
    bridge._cmd(["2", "0", "0", "0"])
    first, _ = env.submit(env.mem_read(0, 0x100, 8))
    second, _ = env.submit(env.mem_read(0, 0x200, 8))
    ur = [env.sent[i]["disp"].completion for i in (first, second)]
    assert env.ep.cfg.aer[0].status == 1 << aer.UNSUP
    env.now = 30
    env.tx_tlp(leaving(env, ur[1], 1), 30)
    assert env.failed == 0 and env.ep.wait_cmd is None
    assert env.sent[first]["race"]["phase"] is None
    env.tx_tlp(leaving(env, ur[0]), 31)
    assert env.failed == 0 and env.sent[first]["race"]["phase"] == "waiting"
    assert env.ep.cfg.aer[0].status == 1 << aer.UNSUP
    assert bridge._cmd_done([]) == "0" and not env.pending


@case
def first_request_held_holds_the_next():
    env, bridge = racing_pf()
    bridge._cmd(["2", "0", "0", "0"])
    first, _ = env.submit(env.mem_read(0, 0x100, 8))
    second, _ = env.submit(env.mem_read(0, 0x200, 8))
    ur = [env.sent[i]["disp"].completion for i in (first, second)]
    env.tx_tlp(leaving(env, ur[0], 1), 30)
    assert env.sent[second]["race"]["phase"] == "held"
    quiet(lambda: env.tx_tlp(leaving(env, ur[1]), 31))
    assert env.failed == 1
    assert env.pending == {}


def stop_with_clear_read():
    env, bridge = running_pf()
    env.now = 10
    assert bridge._cmd(["4", "0", "0", "0"]) == "0"
    ident, _ = env.submit(env.mem_read(0, 0x100, 8))
    env.rx_done(ident, 12)
    disp = env.sent[ident]["disp"]
    assert disp.action == "ur" and disp.completion_stream == 1
    assert env.ep.cfg.aer[0].status == 1 << aer.UNSUP and env.mmio_reads[0]["optional"]
    env.now = 30
    assert bridge._cmd_done([]) == "0" and env.ep.state[0] == 0
    return env, disp


@case
def read_held_by_stop_reaches_axi():
    # STOP leaves the PF unlocked, so a held clear read is delivered. The UR
    # that the fence would have given, and its log, never happened.
    env, disp = stop_with_clear_read()
    env.now = 40
    env.mmio_read(0, 0x100, 0, 3, 1, 40)
    entry = env.pending[disp.tlp.tag]
    assert env.failed == 0 and entry["kind"] == "mmio_read" and not env.mmio_reads
    assert env.ep.cfg.aer[0].status == 0 and not env.ep.cfg.funcs[0].devsta_err
    req, block = entry["tlp"], entry["disp"].read_blocks[0]
    cpl = tlps.completion(env.ep.cfg.rid(0), req.requester_id, req.tag, tlps.CPL_SC,
                          block["byte_count"], block["lower"], block["data"])
    env.tx_tlp(leaving(env, cpl), 50)
    assert env.failed == 0 and not env.pending and not env.idle()


@case
def read_refused_by_stop_keeps_its_log():
    env, disp = stop_with_clear_read()
    env.tx_tlp(leaving(env, disp.completion, 1), 40)
    assert env.failed == 0 and not env.mmio_reads and not env.pending
    assert env.ep.cfg.aer[0].status == 1 << aer.UNSUP


@case
def message_of_a_held_write_may_come():
    # Refused under both states, but only unfenced after STOP does it report
    env, bridge = racing_pf()
    env.ep.config_write(0, 0x48, 0x3, 0x2910 | aer.NFERE | aer.URRE, 2)
    bridge._cmd(["2", "0", "0", "0"])
    bridge._cmd_done([])
    bridge._cmd(["3", "0", "0", "0"])
    bridge._cmd(["4", "0", "0", "0"])
    ident, _ = env.submit(env.mem_write(0, 0x100, bytes(8), 1))
    assert "race" not in env.sent[ident] and env.ep.cfg.aer[0].status == 1 << aer.UNSUP
    assert [m["optional"] for m in env.ep.messages] == [True]
    bridge._cmd_done([])
    assert not env.idle()


@case
def write_held_by_stop_is_passed():
    # A later write reaches AXI first, so the held write never came
    env, bridge = running_pf()
    bridge._cmd(["4", "0", "0", "0"])
    env.submit(env.mem_write(0, 0x100, bytes(8)))
    bridge._cmd_done([])
    env.submit(env.mem_write(0, 0x300, bytes(range(8))))
    assert len(env.mmio_writes) == 2 and env.mmio_writes[0]["optional"]
    env.mmio_write(0, 0x300, 0, 3, 1, [(int.from_bytes(bytes(range(8)), "little"), 0xFF)], 40)
    assert env.failed == 0 and not env.mmio_writes
    assert env.ep.cfg.aer[0].status == 1 << aer.UNSUP


@case
def write_held_by_stop_is_delivered():
    env, bridge = running_pf()
    bridge._cmd(["4", "0", "0", "0"])
    env.submit(env.mem_write(0, 0x100, bytes(range(8))))
    bridge._cmd_done([])
    env.mmio_write(0, 0x100, 0, 3, 1, [(int.from_bytes(bytes(range(8)), "little"), 0xFF)], 40)
    assert env.failed == 0 and not env.mmio_writes and env.ep.cfg.aer[0].status == 0


@case
def status_shows_a_held_write():
    # Bus Master cleared while STOP waits: filtered as locked it sends the PF
    # to ERROR and STOP ends with BAD_STATE, held it is applied after STOP
    for status in (1, 0):
        env, bridge = running_pf()
        disp = racing_write(env, bridge, 0x04, 0x3, 0x2, op="4")
        assert disp.reason == "error" and env.ep.state[0] == 3
        env.now = 30
        assert bridge._cmd_done([str(status)]) == str(status)
        assert env.failed == 0
        if status:
            assert env.ep.state[0] == 3 and env.ep.cause[0] == 1
            assert env.ep.cfg.funcs[0].command == 6
        else:
            assert env.ep.state[0] == 0 and not env.ep.fence[0] and not env.ep.bound[0]
            assert env.ep.cfg.funcs[0].command == 2
            assert env.pending[disp.tlp.tag]["stream"] is None


@case
def config_completions_are_not_owed():
    # A read taken before LOCK may still be queued at its end, and it then
    # leaves clear or on the stream that LOCK brought, with its data
    for stream in (None, 1):
        env, cpl = locked_with(owe_config_read)
        env.now = 51
        env.tx_tlp(leaving(env, cpl, stream), 52)
        assert env.failed == 0 and not env.pending and not env.idle()
        assert env.quiesce_counts == [1, 0]

    # The router's UR of a CfgRd0 on a stream is owed, and it races LOCK
    def owe_prefixed_read(env):
        tlp = tlps.cfg_read(0, env.target_id(0), 0, env.alloc_tag())
        ident, _ = env.submit(env.protect(tlp, 1))
        env.rx_done(ident, 5)
        return env.sent[ident]["disp"].completion
    env, cpl = locked_with(owe_prefixed_read)
    assert cpl.status == tlps.CPL_UR and env.quiesce_counts == [1, 1]
    env.now = 51
    quiet(lambda: env.tx_tlp(tlps.pack(cpl), 48))
    assert env.failed == 1
    env, bridge = racing_pf()
    bridge._cmd(["2", "0", "0", "0"])
    ident, _ = env.submit(env.protect(tlps.cfg_read(0, env.target_id(0), 0, 9), 1))
    assert "race" in env.sent[ident]


def failed_pf_on_stream():
    env, bridge = running_pf()
    assert bridge._cmd(["6", "0", "0", "0"]) == "0" and env.ep.state[0] == 3
    return env, bridge


@case
def config_read_before_the_command_ends_in_the_design():
    # A read taken before the CMD write of LOCK may be served after the block
    # has ended LOCK, before the testbench has seen the end
    env, bridge = racing_pf()
    ident, _ = env.submit(env.cfg_read(0, 0))
    env.rx_done(ident, 5)
    cpl = env.sent[ident]["disp"].completion
    env.now = 10
    bridge._cmd(["2", "0", "0", "0"])
    env.tx_tlp(leaving(env, cpl, 1), 20)
    assert env.failed == 0 and env.ep.wait_cmd is not None
    assert bridge._cmd_done(["0"]) == "0" and env.failed == 0


@case
def config_completion_keeps_its_data():
    # STREAM_OFF ends the binding of the PF in ERROR while the completion of
    # its read is queued: it leaves clear or on the stream, never as CA
    for stream in (None, 1):
        env, bridge = running_pf()
        ident, _ = env.submit(env.cfg_read(0, 0))
        env.rx_done(ident, 5)
        cpl = env.sent[ident]["disp"].completion
        assert bridge._cmd(["6", "0", "0", "0"]) == "0"
        assert env.pending[cpl.tag]["may_abort"]
        env.now = 10
        assert bridge._cmd(["9", "0", "1", "0"]) == "0" and not env.ep.bound[0]
        bridge._cmd_done([])
        env.tx_tlp(leaving(env, cpl, stream), 20)
        assert env.failed == 0 and not env.pending

    env, bridge = failed_pf_on_stream()
    ident, _ = env.submit(env.cfg_read(0, 0))
    cpl = env.sent[ident]["disp"].completion
    bridge._cmd(["9", "0", "1", "0"])
    abort = tlps.completion(cpl.completer_id, cpl.requester_id, cpl.tag, tlps.CPL_CA, 4, 0)
    quiet(lambda: env.tx_tlp(leaving(env, abort), 20))
    assert env.failed >= 1

    # with no change of binding only the binding as now will do
    env, bridge = running_pf()
    ident, _ = env.submit(env.cfg_read(0, 0))
    quiet(lambda: env.tx_tlp(leaving(env, env.sent[ident]["disp"].completion), 20))
    assert env.failed == 1

    # a read taken after STREAM_OFF has ended leaves clear
    env, bridge = failed_pf_on_stream()
    bridge._cmd(["9", "0", "1", "0"])
    bridge._cmd_done([])
    ident, _ = env.submit(env.cfg_read(0, 0))
    cpl = env.sent[ident]["disp"].completion
    quiet(lambda: env.tx_tlp(leaving(env, cpl, 1), 20))
    assert env.failed == 1


@case
def config_read_shows_a_held_write():
    # A locked-field write meets UNLOCK of the PF in ERROR. Its clear
    # completion fits both decisions, so DEVCTL read afterwards settles it.
    for held in (True, False):
        env, bridge = failed_pf_on_stream()
        disp = racing_write(env, bridge, 0x48, 0x3, 0x2810, op="5")
        assert disp.reason == "error" and devctl(env) == 0x2910
        env.now = 30
        assert bridge._cmd_done(["0"]) == "0" and env.ep.state[0] == 0
        env.tx_tlp(leaving(env, disp.completion), 32)
        record = env.sent[disp.ident]["race"]
        assert env.failed == 0 and record["phase"] is None
        ident, _ = env.submit(env.cfg_read(0, 0x48))
        entry = env.pending[env.sent[ident]["disp"].tlp.tag]
        values = [int.from_bytes(bytes(c["expect"].data), "little") & 0x7FFF
                  for c in entry["candidates"]]
        assert values == [0x2910, 0x2810]
        env.tx_tlp(leaving(env, entry["candidates"][int(held)]["expect"]), 40)
        assert env.failed == 0 and not env.pending
        assert record["phase"] == ("held" if held else "waiting")
        assert devctl(env) == (0x2810 if held else 0x2910)


@case
def write_responses_lost_at_link_reset():
    from spk_model import bridge
    env = Environment(Params("large"), 23)
    bridge.env = env
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    env.submit(env.mem_write(0, 0x100, bytes(8)))
    env.mmio_slverr = 2
    beat = ["%016x" % 0, "ff"]
    assert bridge._mmio_w(["0", "256", "0", "3", "1", "0"] + beat) == "slverr"
    record = env.ep.cfg.aer[0]
    assert record.status == 1 << aer.COMP_ABORT

    # its B is still owed when link_reset comes, so its log is free
    env.now = 100
    bridge._link_reset([])
    assert record.status == 0 and record.maybe == 1 << aer.COMP_ABORT

    # a write started before link_reset ends after it, and its error is not logged
    env.now = 105
    record.maybe = 0
    assert bridge._mmio_w(["0", "512", "0", "3", "1", "100"] + beat) == "slverr"
    assert record.status == 0 and env.failed == 0


@case
def read_ended_by_a_fence_before_its_mrd():
    # STOP ends the read on AXI, its MRd drains later, and the tag retires
    # when the dropped completion's bytes arrive
    env = Environment(Params("large"), 23)
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6)):
        env.ep.config_write(0, off, be, val, 2)
    env.dma_read(3, 0, 0x4000, 1)
    env.ep.fence[0] = True
    env.function_fenced(0)
    env.dma_r(3, 0, 2, 1)
    env.tx_mrd(tlps.mem_read(0, 0x4000, 64, 5), 0, None, 10)
    env.submit(env.host_cpl_pop())
    assert env.sent[0]["disp"].reason == "fenced"
    assert 5 not in env.dma_mrd_by_tag and env.failed == 0


@case
def transmit_keys_at_link_reset():
    from spk_model import bridge
    env = Environment(Params("large"), 19)
    bridge.env = env
    for key_set in (0, 1):
        for direction in (RX, TX):
            for sub in range(3):
                env.make_key(direction, 1, sub, key_set, 0x80)
                env.key_loaded(direction, 1, sub, key_set)
    bridge._cmd(["8", "0", "1", "0"])
    bridge._cmd(["10", "0", "1", "1"])
    key = env.ep.key(TX, 1, 0, 1)
    mwr = tlps.mem_write(0x0200, 0x4000, bytes(16))

    def sealed(counter):
        data = wire.seal(key, 1, 0, 1, counter, tlps.header_bytes(mwr), bytes(16))
        return data, wire.parse_prefix(data)

    env.now = 100
    bridge._link_reset([])
    bridge.env = None
    # taken at the edge at which link_reset was raised, under the set from before it
    env.tx_seal(*sealed(0x80))
    env.tx_key_set_check(sealed(0x80)[1])
    assert env.failed == 0
    # one cycle later the key is zeroized and the set is back to 0
    env.now = 101
    quiet(lambda: env.tx_seal(*sealed(0x81)))
    assert env.failed == 1
    quiet(lambda: env.tx_key_set_check(sealed(0x81)[1]))
    assert env.failed == 2


# ----------------------------------------------------------------------------
# MSI-X, AER and DOE
# ----------------------------------------------------------------------------
def enumerated(build="large", vfs=4):
    ep = Endpoint(Params(build))
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, vfs),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        assert ep.config_write(0, off, be, val, 2) == "allow"
    return ep


@case
def aer_logging_and_messages():
    ep = enumerated()
    ep.config_write(0, 0x48, 1, 0x2910 | 0xA, 2)
    read = tlps.mem_read(0, 0x70000000, 8, 9)
    disp = ep.receive(tlps.pack(read))
    assert disp.action == "ur"
    record = ep.cfg.aer[0]
    assert record.status == 1 << 20 and record.pointer == 20
    header = tlps.header_bytes(read)
    assert record.header[0] == int.from_bytes(header[:4], "big") and record.header[3] == 0
    assert ep.cfg.read(0, 0x48, ep.if_info(0))[0] >> 16 & 0xE == 0xA
    assert [m["fatal"] for m in ep.messages] == [False]
    ep.receive(tlps.pack(read))
    assert [m["optional"] for m in ep.messages] == [False, True]
    assert ep.message_sent(False) and ep.message_sent(False) and not ep.messages
    big = tlps.mem_write(0, 0x80000100, bytes(256))
    ep.receive(tlps.pack(big))
    assert record.status & 1 << 18 and record.pointer == 20
    assert not ep.messages, "FERE clear and SERR clear"
    ep.config_write(0, 0x104, 0xF, 1 << 20, 2)
    assert record.pointer == 20 and not record.holds_first()
    ep.config_write(0, 0x108, 0xF, 1 << 20, 2)
    ep.receive(tlps.pack(read))
    assert not ep.messages and not record.holds_first()
    ep.config_write(0, 0x04, 0x3, 0x146, 2)
    ep.config_write(1, 0x04, 3, 4, 2)
    poisoned = tlps.mem_write(0, 0x90000100, bytes(4))
    poisoned.ep = 1
    ep.receive(tlps.pack(poisoned))
    status = ep.cfg.read(1, 0x04, ep.if_info(1))[0]
    assert status >> 16 & 0xC000 == 0xC000 and ep.cfg.aer[1].pointer == 12
    assert [m["func"] for m in ep.messages] == [1]
    assert ep.cfg.read(1, 0x104, ep.if_info(1))[0] == 1 << 12
    ep.config_write(1, 0x04, 0x8, 0xF8000000, 2)
    assert ep.cfg.read(1, 0x04, ep.if_info(1))[0] >> 27 == 0
    ep.link_reset()
    assert ep.cfg.aer[1].status == 1 << 12 and not ep.msg_pending


@case
def length_off_its_frame():
    env = Environment(Params("large"))
    ep = env.ep
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0x90000000), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    ep.config_write(1, 0x04, 3, 4, 2)
    key = bytes(range(32))
    load_stream(ep, 0, counter=5)
    for op, f in ((8, 0), (1, 1), (2, 1), (3, 1)):
        assert ep.command(op, f, 0, 0) == 0
    write = tlps.mem_write(0, 0x90000100, bytes(range(64)))
    header = tlps.header_bytes(write)
    for delta in (-4, -8, -20, 4, 8):
        key = ep.key(RX, 0, 0, 0)
        sealed = wire.seal(key, 0, 0, 0, 5, header, bytes(range(64)))
        framed = sealed[:delta] if delta < 0 else sealed + bytes(delta)
        ident, credits = env.submit(framed)
        disp = env.sent[ident]["disp"]
        assert disp.reason == "malformed length" and credits == {"ph": 1, "pd": 4, "nph": 0,
                                                                 "npd": 0}
        assert ep.rx_next[(0, 0, 0)] == 5 and ep.state[1] == 2
        assert ep.cfg.aer[0].status == 1 << aer.MALF and not ep.cfg.aer[1].status
        assert ep.cfg.aer[0].header == aer.header_log(header)
        ep.config_write(0, 0x104, 0xF, 0xFFFFFFFF, 2)
    ident, _ = env.submit(wire.seal(key, 0, 0, 0, 5, header, bytes(range(64))))
    assert env.sent[ident]["disp"].action == "deliver" and ep.rx_next[(0, 0, 0)] == 6


@case
def error_headers_of_mmio_reads_and_table_accesses():
    env = Environment(Params("large"))
    ep = env.ep
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0), (0x168, 0xF, 0x40), (0x148, 3, 9)):
        ep.config_write(0, off, be, val, 2)
    ep.config_write(1, 0x04, 3, 6, 2)
    for f, addr, resp, bit in ((0, 0x80006038, 2, aer.COMP_ABORT),
                               (1, 0x4000006038, 2, aer.COMP_ABORT),
                               (0, 0x80001000, 3, aer.UNSUP)):
        read = tlps.mem_read(0, addr, 4, 8)
        env.submit(tlps.pack(read))
        assert env.mmio_read_error(f, addr - ep.cfg.func_bar(f), resp)
        record = ep.cfg.aer[f]
        assert record.pointer == bit
        assert record.header == aer.header_log(tlps.header_bytes(read))
        assert {h for _, _, h in record.firsts} == {tuple(record.header)}
        ep.config_write(f, 0x104, 0xF, 0xFFFFFFFF, 2)
    assert aer.header_log(tlps.header_bytes(tlps.mem_read(0, 0x80006038, 4, 8)))[:3] == [
        0x00000001, 0x0000080F, 0x80006038]
    for f, addr in ((0, 0x800F0000), (1, 0x400000E000)):
        read = tlps.mem_read(0, addr, 12, 9)
        env.submit(tlps.pack(read))
        record = ep.cfg.aer[f]
        assert record.pointer == aer.COMP_ABORT
        assert record.header == aer.header_log(tlps.header_bytes(read))
        ep.config_write(f, 0x104, 0xF, 0xFFFFFFFF, 2)


def high_vf_environment():
    """PF BAR0 at 0x8000_0000 and the VF BAR0 at 0x40_0000_0000, VF 1 with
    Memory Space on."""
    env = Environment(Params("large"))
    for off, be, val in ((0x10, 0xF, 0x80000000), (0x04, 3, 6), (0x150, 3, 4),
                         (0x164, 0xF, 0), (0x168, 0xF, 0x40), (0x148, 3, 9)):
        env.ep.config_write(0, off, be, val, 2)
    env.ep.config_write(1, 0x04, 3, 6, 2)
    return env


def answered_write(env, f, offset, nbytes, resp):
    """A clear MWr of the host with requester ID 0x0008, its burst on AXI and
    the B response resp. Returns the model's header log of f."""
    env.submit(env.mem_write(f, offset, bytes(nbytes), requester=8))
    beats = env.mmio_writes[-1]["beats"]
    env.mmio_b_plan = [resp]
    started = env.mmio_write(f, offset, len(beats) - 1, 3, 1,
                             [(0, sum(1 << lane for lane in lanes)) for lanes in beats], 40)
    assert env.mmio_write_response(f, started) == resp and env.failed == 0
    return env.ep.cfg.aer[f]


@case
def error_headers_of_mmio_writes():
    env = high_vf_environment()
    for f, resp, logged in ((0, 2, (0x40000004, 0x000800FF, 0x80006040, 0)),
                            (1, 2, (0x60000004, 0x000800FF, 0x00000040, 0x00006040)),
                            (0, 3, (0x40000004, 0x000800FF, 0x80006040, 0)),
                            (1, 3, (0x60000004, 0x000800FF, 0x00000040, 0x00006040))):
        record = answered_write(env, f, 0x6040, 16, resp)
        assert record.status == 1 << aer.COMP_ABORT and record.pointer == aer.COMP_ABORT
        assert record.firsts == {(True, aer.COMP_ABORT, logged)}
        assert record.read(0x1C) == (logged[0], 0xFFFFFFFF)
        env.ep.config_write(f, 0x104, 0xF, 0xFFFFFFFF, 2)
    record = answered_write(env, 0, 0x100, 8, 0)
    assert record.status == 0 and not record.holds_first()


@case
def mmio_write_errors_keep_their_order():
    env = high_vf_environment()
    first = tuple(aer.header_log(tlps.header_bytes(
        tlps.mem_write(8, 0x80000200, bytes(64)))))
    answered_write(env, 0, 0x200, 64, 2)
    record = answered_write(env, 0, 0x300, 8, 3)
    assert record.firsts == {(True, aer.COMP_ABORT, first)}

    # A read error may have been reported ahead of a write error that the
    # model saw first, but not ahead of one read back
    read = tlps.mem_read(0, 0x4000001000, 4, 7)
    env.submit(tlps.pack(read))
    assert env.mmio_read_error(1, 0x1000, 3)
    record = answered_write(env, 1, 0x400, 4, 2)
    assert {h for _, _, h in record.firsts} == {
        tuple(aer.header_log(tlps.header_bytes(read))),
        tuple(aer.header_log(tlps.header_bytes(tlps.mem_write(8, 0x4000000400, bytes(4)))))}
    assert record.seen(record.status, aer.UNSUP, aer.header_log(tlps.header_bytes(read))) == ""
    record = answered_write(env, 1, 0x500, 4, 2)
    assert record.firsts == {(True, aer.UNSUP, tuple(aer.header_log(tlps.header_bytes(read))))}


@case
def read_error_left_open_by_link_reset():
    env = high_vf_environment()
    read = tlps.mem_read(0, 0x4000003000, 20, 12)
    env.submit(tlps.pack(read))
    assert env.mmio_read_error(1, 0x3000, 2)
    record = env.ep.cfg.aer[1]
    assert record.status == 1 << aer.COMP_ABORT and record.maybe == 0
    env.mmio_responses_lost()
    assert record.status == 0 and record.maybe == 1 << aer.COMP_ABORT
    assert record.seen(0, 0, [0] * 4) == ""

    # an error whose completion has left stays logged
    read = tlps.mem_read(0, 0x4000003100, 4, 13)
    env.submit(tlps.pack(read))
    assert env.mmio_read_error(1, 0x3100, 3)
    env.pending.clear()
    env.mmio_responses_lost()
    assert record.status == 1 << aer.UNSUP and record.maybe == 0


@case
def purge_abort_names_its_request():
    env = high_vf_environment()
    read = tlps.mem_read(0, 0x4000002000, 8, 11)
    env.submit(tlps.pack(read))
    env.submit(env.mem_write(1, 0x2100, bytes(8)))
    env.function_fenced(1)
    record = env.ep.cfg.aer[1]
    assert record.maybe == 1 << aer.COMP_ABORT
    assert record.firsts == {(False, 0, (0, 0, 0, 0)),
                             (True, aer.COMP_ABORT,
                              tuple(aer.header_log(tlps.header_bytes(read))))}
    env.function_fenced(0)
    assert env.ep.cfg.aer[0].maybe == 0


@case
def msix_table_and_interrupts():
    ep = enumerated()
    bar = 0x80000000 + 0xF0000
    for offset, data in ((0x10, 0xFEE01000.to_bytes(4, "little") + bytes(4)),
                         (0x18, (0x1234).to_bytes(4, "little")),
                         (0x1C, bytes(4))):
        disp = ep.receive(tlps.pack(tlps.mem_write(0, bar + offset, data)))
        assert disp.action == "msix", disp.reason
    assert ep.msix_request(0, 1) == "drop"
    ep.config_write(0, 0x80, 0xC, 0x80000000, 2)
    assert ep.msix_request(0, 1) == "send"
    assert ep.msix_out[-1]["addr"] == 0xFEE01000 and ep.msix_out[-1]["data"] == 0x1234
    assert ep.msix_request(0, 0) == "pending" and ep.msix_request(0, 40) == "drop"
    read = tlps.mem_read(0, 0x80000000 + 0xF8000, 8, 3)
    disp = ep.receive(tlps.pack(read))
    assert bytes(disp.completion.data) == bytes([1, 0, 0, 0, 0, 0, 0, 0]) and disp.mask
    ep.config_write(0, 0x80, 0xC, 0xC0000000, 2)
    assert ep.msix_request(0, 1) == "pending"
    ep.config_write(0, 0x80, 0xC, 0x80000000, 2)
    assert [e["vector"] for e in ep.msix_out] == [1, 1]
    assert ep.cfg.msix[0].pending == 1
    wrong = tlps.mem_read(0, bar, 12, 4)
    disp = ep.receive(tlps.pack(wrong))
    assert disp.completion.status == tlps.CPL_CA and ep.cfg.aer[0].pointer == 15
    assert ep.cfg.aer[0].header[2] == bar
    disp = ep.receive(tlps.pack(tlps.mem_read(0, bar + 0x1000, 8, 5)))
    assert disp.action == "deliver"
    vf = ep.receive(tlps.pack(tlps.mem_read(0, 0x90010000 + 0xE000, 4, 6)))
    assert vf.action == "msix" and vf.mask == 0


@case
def interrupts_taken_while_a_command_runs():
    def with_vector(env):
        env.ep.cfg.funcs[0].msix_ctrl |= 0x8000
        env.ep.cfg.msix[0].entries[3] = [0xFEE00000, 0, 0x33, 0]
        return tlps.mem_write(0x0200, 0xFEE00000, (0x33).to_bytes(4, "little"))

    # LOCK: each request sends once, clear or on the stream
    env, bridge = racing_pf()
    mwr = with_vector(env)
    env.now = 10
    assert bridge._cmd(["2", "0", "0", "0"]) == "0"
    env.now = 12
    assert bridge._msix_free(["0", "3"]) == "free"
    assert bridge._msix_free(["0", "3"]) == "free"
    env.tx_tlp(leaving(env, mwr), 20)
    env.now = 30
    assert bridge._cmd_done([]) == "0"
    env.tx_tlp(leaving(env, mwr, 1), 32)
    assert bridge._msix_free_end(["0"]) == "0" and env.failed == 0

    # and none may be lost, since LOCK raises no fence
    env, bridge = racing_pf()
    with_vector(env)
    assert bridge._cmd(["2", "0", "0", "0"]) == "0"
    assert bridge._msix_free(["0", "3"]) == "free"
    assert bridge._cmd_done([]) == "0"
    assert quiet(lambda: bridge._msix_free_end(["0"])) == "1" and env.failed == 1

    # STOP: on the stream, dropped under the fence, or clear after the end
    env, bridge = running_pf()
    mwr = with_vector(env)
    assert bridge._cmd(["4", "0", "0", "0"]) == "0"
    for _ in range(3):
        assert bridge._msix_free(["0", "3"]) == "free"
    env.tx_tlp(leaving(env, mwr, 1), 20)
    assert bridge._cmd_done([]) == "0"
    env.tx_tlp(leaving(env, mwr), 40)
    assert bridge._msix_free_end(["0"]) == "1" and env.failed == 0

    # a fixed request after the end takes a clear MWr ahead of a free one
    env, bridge = running_pf()
    mwr = with_vector(env)
    assert bridge._cmd(["4", "0", "0", "0"]) == "0"
    assert bridge._msix_free(["0", "3"]) == "free"
    assert bridge._cmd_done([]) == "0"
    assert bridge._msix(["0", "3"]) == "send"
    env.tx_tlp(leaving(env, mwr), 40)
    assert bridge._msix_free_end(["0"]) == "1" and env.failed == 0 and not env.ep.msix_out

    # a free request never leaves on a stream the function has not used
    env, bridge = running_pf()
    mwr = with_vector(env)
    assert bridge._cmd(["4", "0", "0", "0"]) == "0"
    assert bridge._msix_free(["0", "3"]) == "free"
    for sub in range(3):
        env.make_key(TX, 2, sub, 0, 0x40)
        env.key_loaded(TX, 2, sub, 0)
    env.ep.active[2] = True
    quiet(lambda: env.tx_tlp(leaving(env, mwr, 2), 20))
    assert env.failed >= 1


@case
def doe_exchange_and_abort():
    ep = enumerated()
    doe = ep.cfg.doe
    ep.config_write(0, 0x188, 1, 2, 2)
    for dw in (0x00010001, 3, 0xCAFE):
        ep.config_write(0, 0x190, 0xF, dw, 2)
    ep.config_write(0, 0x188, 8, 1 << 31, 2)
    assert doe.busy and doe.fw_read(0) == 1 | 2 | 3 << 16
    assert [doe.fw_read(0x10) for _ in range(4)] == [0x00010001, 3, 0xCAFE, 0]
    doe.fw_write(0x08, 2)
    doe.fw_write(0x14, 0x11)
    doe.fw_write(0x14, 0x22)
    assert doe.fw_write(0x04, 1) and doe.ready and not doe.busy
    assert ep.cfg.read(0, 0x194, ep.if_info(0))[0] == 0x11
    ep.config_write(0, 0x194, 0xF, 0, 2)
    assert ep.cfg.read(0, 0x194, ep.if_info(0))[0] == 0x22
    ep.config_write(0, 0x194, 0xF, 0, 2)
    assert not doe.ready and ep.cfg.read(0, 0x194, ep.if_info(0))[0] == 0
    ep.config_write(0, 0x18C, 1, 2, 2)
    ep.config_write(0, 0x190, 0xF, 1, 2)
    ep.config_write(0, 0x188, 8, 1 << 31, 2)
    assert doe.error and not doe.busy and not doe.mailbox
    ep.config_write(0, 0x188, 1, 3, 2)
    assert not doe.error and doe.int_status and doe.aborted
    for n in range(1025):
        ep.config_write(0, 0x190, 0xF, 1024 if n == 1 else n, 2)
    assert doe.error and not doe.mailbox


@case
def doe_send_without_response():
    ep = enumerated()
    doe = ep.cfg.doe
    ep.config_write(0, 0x188, 1, 2, 2)
    for dw in (0x00010001, 3, 0xBEEF):
        ep.config_write(0, 0x190, 0xF, dw, 2)
    ep.config_write(0, 0x188, 8, 1 << 31, 2)
    assert doe.busy and not doe.int_status
    assert [doe.fw_read(0x10) for _ in range(3)] == [0x00010001, 3, 0xBEEF]
    doe.fw_write(0x08, 0)
    assert doe.fw_write(0x04, 1) and doe.interrupts == 1
    assert not doe.busy and not doe.ready and doe.int_status
    assert ep.cfg.read(0, 0x18C, ep.if_info(0))[0] == 0x00000002
    # no second vector while Interrupt Status stays set
    for dw in (0x00010001, 2):
        ep.config_write(0, 0x190, 0xF, dw, 2)
    ep.config_write(0, 0x188, 8, 1 << 31, 2)
    assert not doe.fw_write(0x04, 1) and doe.interrupts == 1
    # and none with Interrupt Enable clear
    ep.config_write(0, 0x18C, 1, 2, 2)
    ep.config_write(0, 0x188, 1, 0, 2)
    for dw in (0x00010001, 2):
        ep.config_write(0, 0x190, 0xF, dw, 2)
    ep.config_write(0, 0x188, 8, 1 << 31, 2)
    assert not doe.fw_write(0x04, 1) and doe.int_status and doe.interrupts == 1


def main():
    passed = failed = 0
    for function in CASES:
        try:
            function()
            passed += 1
        except Exception:
            failed += 1
            print("FAIL %s" % function.__name__)
            traceback.print_exc()
    print("RESULT: model %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
