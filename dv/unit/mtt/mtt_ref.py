"""Reference of the translation unit: key entries, lookups and invalidation, from the interface."""

LINE = 64
SMALL_SHIFT = 12
LARGE_SHIFT = 21

# key_status_e
KEY_OK, KEY_ERR_INDEX, KEY_ERR_STATE, KEY_ERR_PD, KEY_ERR_RIGHTS, KEY_ERR_BOUNDS, KEY_ERR_KEY_BYTE = range(7)
# key entry state
STATE_FREE, STATE_VALID, STATE_INVALID = range(3)
# access_t bits
LOCAL_WRITE, REMOTE_WRITE, REMOTE_READ, REMOTE_ATOMIC = 1, 2, 4, 8
REMOTE_RIGHTS = REMOTE_WRITE | REMOTE_READ | REMOTE_ATOMIC


class Memory:
    """Sparse little-endian host memory of 64 B lines."""

    def __init__(self):
        self.lines = {}

    def read(self, addr, length):
        out = bytearray()
        while length:
            line, offset = divmod(addr, LINE)
            take = min(length, LINE - offset)
            out += self.lines.get(line, bytes(LINE))[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write(self, addr, data):
        data = bytes(data)
        while data:
            line, offset = divmod(addr, LINE)
            take = min(len(data), LINE - offset)
            old = bytearray(self.lines.get(line, bytes(LINE)))
            old[offset:offset + take] = data[:take]
            self.lines[line] = bytes(old)
            addr += take
            data = data[take:]


class KeyEntry:
    """The 64 B memory key entry of the interface."""

    FIELDS = (("key_byte", 0, 8), ("pd", 8, 16), ("state", 24, 2), ("rights", 32, 4), ("page_2m", 40, 1),
              ("generation", 48, 8), ("base_va", 56, 64), ("length", 120, 64), ("pt_addr", 184, 64))

    def __init__(self, **fields):
        for name, _, _ in self.FIELDS:
            setattr(self, name, fields.get(name, 0))

    @classmethod
    def decode(cls, data):
        value = int.from_bytes(data, "little")
        return cls(**{name: value >> low & ((1 << width) - 1) for name, low, width in cls.FIELDS})

    def encode(self):
        value = 0
        for name, low, width in self.FIELDS:
            value |= (getattr(self, name) & ((1 << width) - 1)) << low
        return value.to_bytes(64, "little")


class Reference:
    def __init__(self, mem, key_base):
        self.mem = mem
        self.key_base = key_base

    def entry_addr(self, key):
        return self.key_base + (key >> 8) * 64

    def entry(self, key):
        return KeyEntry.decode(self.mem.read(self.entry_addr(key), 64))

    def lookup(self, key, va, length, pd, need, check=False):
        """Status and the two physical segments of a lookup. A check gives the status alone."""
        if length == 0 and not check:
            return (KEY_OK, 0, 0, 0, 0)
        entry = self.entry(key)
        if entry.state != STATE_VALID:
            status = KEY_ERR_STATE
        elif entry.key_byte != key & 0xFF:
            status = KEY_ERR_KEY_BYTE
        elif entry.pd != pd:
            status = KEY_ERR_PD
        elif need & ~entry.rights:
            status = KEY_ERR_RIGHTS
        elif va < entry.base_va or va + length > entry.base_va + entry.length:
            status = KEY_ERR_BOUNDS
        else:
            status = KEY_OK
        if status != KEY_OK or check:
            return (status, 0, 0, 0, 0)
        shift = LARGE_SHIFT if entry.page_2m else SMALL_SHIFT
        size = 1 << shift
        page = (va >> shift) - (entry.base_va >> shift)
        offset = va % size
        seg0_len = min(length, size - offset)
        seg1_len = length - seg0_len
        seg0_addr = self.frame(entry, page, shift) + offset
        seg1_addr = self.frame(entry, page + 1, shift) if seg1_len else 0
        return (KEY_OK, seg0_addr, seg0_len, seg1_addr, seg1_len)

    def frame(self, entry, page, shift):
        pte = int.from_bytes(self.mem.read(entry.pt_addr + 8 * page, 8), "little")
        return pte >> shift << shift

    def may_invalidate(self, key, pd, check_pd, remote):
        entry = self.entry(key)
        return (entry.state == STATE_VALID and entry.key_byte == key & 0xFF
                and (not check_pd or entry.pd == pd)
                and (not remote or entry.rights & REMOTE_RIGHTS != 0))

    def invalidated(self, key):
        """The entry as an invalidation leaves it: invalid, with the next generation."""
        entry = self.entry(key)
        entry.state = STATE_INVALID
        entry.generation = (entry.generation + 1) % 256
        return entry
