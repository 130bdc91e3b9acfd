# ============================================================================
# tlps.py : TLP headers built and parsed with cocotbext-pcie
# ============================================================================
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

CPL_SC = int(CplStatus.SC)
CPL_UR = int(CplStatus.UR)
CPL_CRS = int(CplStatus.CRS)
CPL_CA = int(CplStatus.CA)
CPL_STATUSES = (CPL_SC, CPL_UR, CPL_CRS, CPL_CA)

MSG_VENDOR_0, MSG_VENDOR_1 = 0x7E, 0x7F


def _id(value):
    return PcieId.from_int(value) if isinstance(value, int) else value


def _addr_type(addr, small, large):
    return small if addr < (1 << 32) else large


def mem_write(requester, addr, data, tag=0, fbe=None, lbe=None, attr=0):
    """MWr at a DW address with whole-DW data and explicit byte enables."""
    tlp = Tlp()
    tlp.fmt_type = _addr_type(addr, TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)
    tlp.requester_id = _id(requester)
    tlp.tag = tag
    tlp.attr = attr
    tlp.address = addr & ~3
    tlp.set_data(data)
    tlp.first_be = 0xF if fbe is None else fbe
    tlp.last_be = (0xF if tlp.length > 1 else 0) if lbe is None else lbe
    return tlp


def mem_write_bytes(requester, addr, data, tag=0):
    tlp = Tlp()
    tlp.fmt_type = _addr_type(addr, TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)
    tlp.requester_id = _id(requester)
    tlp.tag = tag
    tlp.set_addr_be_data(addr, data)
    return tlp


def mem_read(requester, addr, nbytes, tag, attr=0):
    tlp = Tlp()
    tlp.fmt_type = _addr_type(addr, TlpType.MEM_READ, TlpType.MEM_READ_64)
    tlp.requester_id = _id(requester)
    tlp.tag = tag
    tlp.attr = attr
    tlp.set_addr_be(addr, nbytes)
    return tlp


def cfg_read(requester, target, reg, tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CFG_READ_0
    tlp.requester_id = _id(requester)
    tlp.completer_id = _id(target)
    tlp.tag = tag
    tlp.address = reg & 0xFFC
    tlp.length = 1
    tlp.first_be = 0xF
    return tlp


def cfg_write(requester, target, reg, be, value, tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CFG_WRITE_0
    tlp.requester_id = _id(requester)
    tlp.completer_id = _id(target)
    tlp.tag = tag
    tlp.address = reg & 0xFFC
    tlp.set_data(value.to_bytes(4, "little"))
    tlp.first_be = be
    return tlp


def completion(completer, requester, tag, status, byte_count, lower_addr, data=b"",
               attr=0, tc=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if data else TlpType.CPL
    tlp.completer_id = _id(completer)
    tlp.requester_id = _id(requester)
    tlp.tag = tag
    tlp.status = CplStatus(status)
    tlp.byte_count = byte_count
    tlp.lower_address = lower_addr & 0x7F
    tlp.attr = attr
    tlp.tc = tc
    if data:
        tlp.set_data(data)
    return tlp


def header_bytes(tlp):
    return bytes(tlp.pack_header())


def pack(tlp):
    return bytes(tlp.pack())


def unpack(header, payload):
    """Tlp from a clear header and its payload."""
    return Tlp.unpack(bytearray(header) + bytearray(payload))


def other_class(header):
    """Receive class of a TLP that the model does not unpack as a request or
    completion of the main path: msg, vendor1, io, locked, atomic, cpllk or None."""
    fmt_type = bytes(header)[0]
    kind_bits = fmt_type & 0x1F
    if kind_bits & 0x18 == 0x10:
        return "vendor1" if bytes(header)[7] == MSG_VENDOR_1 else "msg"
    if kind_bits == 0x02:
        return "io"
    if kind_bits == 0x01:
        return "locked"
    if kind_bits == 0x0B:
        return "cpllk"
    if kind_bits in (0x0C, 0x0D, 0x0E) and fmt_type & 0x40:
        return "atomic"
    return None


def raw_sub_stream(header):
    cls = other_class(header)
    if cls in ("msg", "vendor1"):
        return 0
    if cls == "cpllk":
        return 2
    return 1


def raw_credits(header):
    """Receive credits of a TLP of other_class() from its header."""
    header = bytes(header)
    length = ((header[2] & 0x03) << 8) | header[3]
    data = ((length or 1024) + 3) // 4 if header[0] & 0x40 else 0
    cls = other_class(header)
    if cls in ("msg", "vendor1"):
        return {"ph": 1, "pd": data, "nph": 0, "npd": 0}
    if cls == "cpllk":
        return {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
    return {"ph": 0, "pd": 0, "nph": 1, "npd": data}


def header_credits(header):
    """Receive credits of any TLP from its header alone, as section 2.4 counts
    them: posted for a memory write or a message, none for a completion."""
    header = bytes(header)
    length = ((header[2] & 0x03) << 8) | header[3]
    data = ((length or 1024) + 3) // 4 if header[0] & 0x40 else 0
    kind = header[0] & 0x1F
    if kind in (0x0A, 0x0B):
        return {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
    if (kind == 0x00 and header[0] & 0x40) or kind >> 3 == 0x2:
        return {"ph": 1, "pd": data, "nph": 0, "npd": 0}
    return {"ph": 0, "pd": 0, "nph": 1, "npd": data}


def message(requester, code, routing=3, tag=0, data=b""):
    """Msg or MsgD with a 4 DW header. cocotbext-pcie packs no message."""
    length = len(data) // 4
    header = bytes([(0x70 if data else 0x30) | routing, 0, length >> 8 & 0x3, length & 0xFF,
                    requester >> 8 & 0xFF, requester & 0xFF, tag & 0xFF, code]) + bytes(8)
    return header + bytes(data)


def request(fmt_type, requester, addr, tag, data=b"", fbe=0xF, lbe=0):
    """I/O, locked and atomic requests, which the DMA path never builds."""
    tlp = Tlp()
    tlp.fmt_type = fmt_type
    tlp.requester_id = _id(requester)
    tlp.tag = tag
    tlp.address = addr & ~3
    if data:
        tlp.set_data(data)
    else:
        tlp.length = 1
    tlp.first_be = fbe
    tlp.last_be = lbe
    return tlp


def with_status(wire_bytes, offset, status):
    """Completion bytes with the status field rewritten, for reserved values."""
    raw = bytearray(wire_bytes)
    raw[offset + 6] = (raw[offset + 6] & 0x1F) | (status & 7) << 5
    return bytes(raw)


def kind(tlp):
    """One of mwr, mrd, cfgrd, cfgwr, cpl, cpld, other."""
    ft = tlp.fmt_type
    if ft in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64):
        return "mwr"
    if ft in (TlpType.MEM_READ, TlpType.MEM_READ_64):
        return "mrd"
    if ft == TlpType.CFG_READ_0:
        return "cfgrd"
    if ft == TlpType.CFG_WRITE_0:
        return "cfgwr"
    if ft == TlpType.CPL:
        return "cpl"
    if ft == TlpType.CPL_DATA:
        return "cpld"
    return "other"


def sub_stream(tlp):
    k = kind(tlp)
    if k == "mwr":
        return 0
    if k in ("cpl", "cpld"):
        return 2
    return 1


def credits(tlp):
    """Receive credits as {ph, pd, nph, npd}."""
    k = kind(tlp)
    data = (tlp.length + 3) // 4 if tlp.has_data() else 0
    if tlp.fmt_type in (TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA):
        return {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
    if k == "mwr":
        return {"ph": 1, "pd": data, "nph": 0, "npd": 0}
    if k in ("cpl", "cpld"):
        return {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
    return {"ph": 0, "pd": 0, "nph": 1, "npd": data}
