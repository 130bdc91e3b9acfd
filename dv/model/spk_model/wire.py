# ============================================================================
# wire.py : stream TLP format and AES-256-GCM protection
# ============================================================================
import struct

from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

PREFIX_TYPE = 0x9E
SUB_POSTED = 0
SUB_NONPOSTED = 1
SUB_COMPLETION = 2
CTR_MAX = (1 << 64) - 1
TAG_BYTES = 16


# ----------------------------------------------------------------------------
# Prefix
# ----------------------------------------------------------------------------
def prefix_dw0(stream, sub, key_set, discard=0, integrity=0):
    return bytes([PREFIX_TYPE, stream & 0xFF,
                  ((sub & 3) << 6) | ((key_set & 1) << 5) | ((discard & 1) << 4)
                  | ((integrity & 1) << 3), 0])


def parse_prefix(wire):
    """Fields of a stream prefix, or None for a clear TLP."""
    if len(wire) < 12 or wire[0] != PREFIX_TYPE:
        return None
    return {
        "stream": wire[1],
        "sub": wire[2] >> 6,
        "key_set": (wire[2] >> 5) & 1,
        "discard": (wire[2] >> 4) & 1,
        "integrity": (wire[2] >> 3) & 1,
        "reserved": ((wire[2] & 0x07) << 8) | wire[3],
        "counter": int.from_bytes(wire[4:12], "big"),
    }


def header_dw(header):
    """Header length in DW from Fmt (3 or 4)."""
    return 4 if header[0] & 0x20 else 3


def has_data(header):
    return bool(header[0] & 0x40)


def length_dw(header):
    length = ((header[2] & 0x03) << 8) | header[3]
    if length == 0 and has_data(header):
        length = 1024
    return length if has_data(header) else 0


# ----------------------------------------------------------------------------
# GCM pieces
# ----------------------------------------------------------------------------
def hash_key(key):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(bytes(16)) + encryptor.finalize()


def xor_bytes(left, right):
    return bytes(a ^ b for a, b in zip(left, right))


def gcm_inputs(stream, sub, key_set, counter, header, integrity=0):
    dw0 = prefix_dw0(stream, sub, key_set, 0, integrity)
    iv = dw0 + counter.to_bytes(8, "big")
    aad = dw0 + bytes(header)
    return iv, aad


def length_block(aad_bytes, text_bytes, discard):
    return struct.pack(">QQ", (aad_bytes * 8) | (discard << 63), text_bytes * 8)


def keystream(key, iv, nbytes):
    """GCM keystream of a message, which starts at inc32(J0)."""
    encryptor = Cipher(algorithms.AES(key), modes.CTR(iv + b"\x00\x00\x00\x02")).encryptor()
    return encryptor.update(bytes(nbytes)) + encryptor.finalize()


def seal(key, stream, sub, key_set, counter, header, payload, discard=0, integrity=0):
    """Wire bytes of a stream TLP: prefix, clear header, ciphertext, tag."""
    iv, aad = gcm_inputs(stream, sub, key_set, counter, header, integrity)
    text = bytes(payload)

    # An integrity-only payload is sealed pre-masked with the keystream, so the
    # encryption puts it on the wire in clear and hashes exactly those bytes
    if integrity:
        text = xor_bytes(text, keystream(key, iv, len(text)))
    sealed = AESGCM(key).encrypt(iv, text, aad)
    text, tag = sealed[:-TAG_BYTES], sealed[-TAG_BYTES:]
    if discard:
        tag = xor_bytes(tag, hash_key(key))
    return (prefix_dw0(stream, sub, key_set, discard, integrity) + counter.to_bytes(8, "big")
            + bytes(header) + text + tag)


def split(wire):
    """Split stream TLP wire bytes into prefix fields, header, body, tag."""
    fields = parse_prefix(wire)
    body = wire[12:]
    hdr_len = 4 * header_dw(body)
    header = body[:hdr_len]
    text = body[hdr_len:len(body) - TAG_BYTES]
    tag = body[len(body) - TAG_BYTES:]
    return fields, bytes(header), bytes(text), bytes(tag)


def open_tlp(key, wire, integrity=None):
    """Check and decrypt a stream TLP. Returns (fields, header, plaintext or
    None). With integrity given, a mode bit that differs from it fails as a
    tag would."""
    fields, header, text, tag = split(wire)
    if integrity is not None and integrity != fields["integrity"]:
        return fields, header, None
    integrity = fields["integrity"]
    if fields["discard"]:
        tag = xor_bytes(tag, hash_key(key))
    iv, aad = gcm_inputs(fields["stream"], fields["sub"], fields["key_set"],
                         fields["counter"], header, integrity)
    try:
        plain = AESGCM(key).decrypt(iv, text + tag, aad)
    except InvalidTag:
        plain = None
    if integrity and plain is not None:
        plain = text
    return fields, header, plain


# ----------------------------------------------------------------------------
# Beats
# ----------------------------------------------------------------------------
def to_beats(tlps, seg_n):
    """Pack TLPs into beats as the link does: one TLP start per segment at most.

    Returns a list of (data int, sop mask, eop mask, eop_ptr int).
    """
    beats = []
    words = []
    for tlp in tlps:
        dws = [int.from_bytes(tlp[i:i + 4], "little") for i in range(0, len(tlp), 4)]
        words.append(dws)
    index = 0
    current = None
    while index < len(words) or current:
        data = sop = eop = ptr = 0
        for seg in range(seg_n):
            if current is None:
                if index >= len(words):
                    break
                current = list(words[index])
                index += 1
                sop |= 1 << seg
            take = current[:8]
            current = current[8:]
            for k, dw in enumerate(take):
                data |= dw << (32 * (8 * seg + k))
            if not current:
                eop |= 1 << seg
                ptr |= (len(take) - 1) << (3 * seg)
                current = None
        beats.append((data, sop, eop, ptr))
    return beats
