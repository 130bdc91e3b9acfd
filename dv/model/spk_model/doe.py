# ============================================================================
# doe.py : DOE mailboxes, host and firmware sides
# ============================================================================
MAILBOX_DW = 1024
DOE_HEADER = 0x0001002E
DOE_CAP = 0x00000001

CTRL_ABORT = 1 << 0
CTRL_INT_ENABLE = 1 << 1
CTRL_GO = 1 << 31
STATUS_BUSY = 1 << 0
STATUS_INT = 1 << 1
STATUS_ERROR = 1 << 2
STATUS_READY = 1 << 31

FW_SEND = 1 << 0
FW_CLEAR_ABORTED = 1 << 2


class Doe:
    def __init__(self):
        self.int_enable = False
        self.int_status = False
        self.rsp_len = 0
        self.aborted = False
        self.rsp_buffer = [0] * MAILBOX_DW
        self.clear_exchange()
        self.interrupts = 0
        self.fw_event = False

    def clear_exchange(self):
        self.mailbox = []
        self.busy = False
        self.error = False
        self.ready = False
        self.response = []
        self.read_pointer = 0
        self.request = None
        self.req_pointer = 0
        self.rsp_pointer = 0

    # ------------------------------------------------------------------------
    # Interrupt Status
    # ------------------------------------------------------------------------
    def raise_status(self):
        """Interrupt Status set. True when vector 0 of the PF is requested."""
        rising = not self.int_status
        self.int_status = True
        if rising and self.int_enable:
            self.interrupts += 1
            return True
        return False

    # ------------------------------------------------------------------------
    # Host side, offsets from 0x180
    # ------------------------------------------------------------------------
    def host_read(self, rel):
        if rel == 0x00:
            return DOE_HEADER
        if rel == 0x04:
            return DOE_CAP
        if rel == 0x08:
            return CTRL_INT_ENABLE if self.int_enable else 0
        if rel == 0x0C:
            return (int(self.busy) | int(self.int_status) << 1 | int(self.error) << 2
                    | int(self.ready) << 31)
        if rel == 0x14 and self.ready:
            return self.response[self.read_pointer]
        return 0

    def host_write(self, rel, be, data):
        """Returns True when the write requests PF vector 0."""
        interrupt = False
        if rel == 0x08:
            if be & 1:
                self.int_enable = bool(data & CTRL_INT_ENABLE)
            if be & 1 and data & CTRL_ABORT:
                interrupt = self.abort()
            elif be & 8 and data & CTRL_GO:
                self.go()
        elif rel == 0x0C:
            if be & 1 and data & STATUS_INT:
                self.int_status = False
        elif rel == 0x10 and be:
            if self.error:
                pass
            elif self.busy or self.ready:
                self.error = True
            elif len(self.mailbox) >= MAILBOX_DW:
                self.error = True
                self.mailbox = []
            else:
                self.mailbox.append(data)
        elif rel == 0x14 and be:
            if not self.ready:
                self.error = True
            else:
                self.read_pointer += 1
                if self.read_pointer >= len(self.response):
                    self.ready = False
                    self.response = []
                    self.read_pointer = 0
        return interrupt

    def object_length(self):
        if len(self.mailbox) < 2:
            return None
        length = self.mailbox[1] & 0x3FFFF
        return length or 1 << 18

    def go(self):
        if self.error:
            return
        if self.busy or self.ready:
            self.error = True
            return
        if len(self.mailbox) < 2 or len(self.mailbox) != self.object_length():
            self.error = True
            self.mailbox = []
            return
        self.busy = True
        self.request = list(self.mailbox)
        self.req_pointer = 0
        self.rsp_pointer = 0
        self.fw_event = True

    def abort(self, reset=False):
        """Abort, or link_reset and PF FLR with reset set."""
        self.clear_exchange()
        if reset:
            self.int_status = False
            self.int_enable = False
            self.aborted = True
            self.fw_event = True
            return False
        self.aborted = True
        self.fw_event = True
        return self.raise_status()

    # ------------------------------------------------------------------------
    # Firmware side, APB offsets from 0x1000
    # ------------------------------------------------------------------------
    def fw_read(self, rel):
        if rel == 0x00:
            length = len(self.request) if self.request is not None else 0
            return (int(self.request is not None) | int(self.busy) << 1 | int(self.ready) << 2
                    | int(self.error) << 3 | int(self.aborted) << 4 | (length & 0x7FF) << 16)
        if rel == 0x08:
            return self.rsp_len
        if rel == 0x0C:
            return self.req_pointer | self.rsp_pointer << 16
        if rel == 0x10:
            if self.request is None or self.req_pointer >= len(self.request):
                return 0
            value = self.request[self.req_pointer]
            self.req_pointer += 1
            return value
        return 0

    def fw_write(self, rel, data):
        """Returns True when the write requests PF vector 0."""
        if rel == 0x04:
            if data & FW_CLEAR_ABORTED:
                self.aborted = False
            if data & FW_SEND and self.request is not None:
                return self.send()
        elif rel == 0x08:
            self.rsp_len = data & 0x7FF
        elif rel == 0x14:
            if self.request is not None and self.rsp_pointer < MAILBOX_DW:
                self.rsp_buffer[self.rsp_pointer] = data
                self.rsp_pointer += 1
        return False

    def send(self):
        count = min(self.rsp_len, MAILBOX_DW)
        self.request = None
        self.busy = False
        self.mailbox = []
        # Busy clearing sets Interrupt Status even when no object follows
        if count:
            self.response = self.rsp_buffer[:count]
            self.read_pointer = 0
            self.ready = True
        return self.raise_status()
