"""Sparse byte-addressed host memory for the model."""

PAGE = 4096


class SparseMem:
    def __init__(self):
        self.pages = {}

    def write(self, addr, data):
        data = bytes(data)
        pos = 0
        while pos < len(data):
            page, off = divmod(addr + pos, PAGE)
            n = min(PAGE - off, len(data) - pos)
            buf = self.pages.setdefault(page, bytearray(PAGE))
            buf[off:off + n] = data[pos:pos + n]
            pos += n

    def read(self, addr, length):
        out = bytearray()
        pos = 0
        while pos < length:
            page, off = divmod(addr + pos, PAGE)
            n = min(PAGE - off, length - pos)
            buf = self.pages.get(page)
            out += buf[off:off + n] if buf is not None else bytes(n)
            pos += n
        return bytes(out)


class MirrorMem:
    """Software's view: every write goes to each copy, reads come from the first."""

    def __init__(self, *mems):
        self.mems = list(mems)

    def write(self, addr, data):
        for mem in self.mems:
            mem.write(addr, data)

    def read(self, addr, length):
        return bytes(self.mems[0].read(addr, length))
