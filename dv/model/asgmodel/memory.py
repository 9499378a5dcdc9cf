import numpy as np

PAGE = 4096
ADDR_MASK = 0xFFFFFFFF


class Memory:
    """Sparse 32-bit byte-addressed memory kept as 4 KiB pages.

    Bytes never written read as ``fill`` (0 by default).
    """

    def __init__(self, fill=0):
        self.pages = {}
        self.fill = fill

    def _page(self, number, create):
        page = self.pages.get(number)
        if page is None and create:
            page = bytearray([self.fill]) * PAGE
            self.pages[number] = page
        return page

    def write(self, addr, data):
        """Write bytes at addr, wrapping at 2**32."""
        data = bytes(data)
        pos = 0
        addr &= ADDR_MASK
        while pos < len(data):
            number, offset = divmod(addr, PAGE)
            n = min(PAGE - offset, len(data) - pos)
            self._page(number, True)[offset:offset + n] = data[pos:pos + n]
            pos += n
            addr = (addr + n) & ADDR_MASK

    def read(self, addr, n):
        """Read n bytes at addr."""
        out = bytearray()
        addr &= ADDR_MASK
        while len(out) < n:
            number, offset = divmod(addr, PAGE)
            k = min(PAGE - offset, n - len(out))
            page = self._page(number, False)
            if page is None:
                out += bytes([self.fill]) * k
            else:
                out += page[offset:offset + k]
            addr = (addr + k) & ADDR_MASK
        return bytes(out)

    def written_pages(self):
        """Sorted page numbers that hold written data."""
        return sorted(self.pages)

    def copy(self):
        """Deep copy."""
        other = Memory(self.fill)
        other.pages = {k: bytearray(v) for k, v in self.pages.items()}
        return other

    # IMAGES AND PLANES

    def put_image(self, addr, stride, img, pix12):
        """Store an H x W image: bytes (8-bit) or 16-bit LE words (12-bit).

        12-bit words are written whole, so bits 15:12 of ``img`` reach
        memory and can be used to check that the engine ignores them.
        """
        img = np.asarray(img)
        for y in range(img.shape[0]):
            if pix12:
                row = img[y].astype('<u2').tobytes()
            else:
                row = img[y].astype(np.uint8).tobytes()
            self.write(addr + y * stride, row)

    def get_image(self, addr, stride, w, h, pix12):
        """H x W int32 image as the engine reads it (bits 11:0 with pix12)."""
        out = np.zeros((h, w), np.int32)
        for y in range(h):
            if pix12:
                row = np.frombuffer(self.read(addr + y * stride, 2 * w), '<u2')
                out[y] = row & 0xFFF
            else:
                out[y] = np.frombuffer(self.read(addr + y * stride, w), np.uint8)
        return out

    def put_plane16(self, addr, stride, plane):
        """Store an H x W plane of 16-bit LE values."""
        plane = np.asarray(plane)
        for y in range(plane.shape[0]):
            self.write(addr + y * stride, plane[y].astype('<u2').tobytes())

    def put_plane8(self, addr, stride, plane):
        """Store an H x W plane of bytes."""
        plane = np.asarray(plane)
        for y in range(plane.shape[0]):
            self.write(addr + y * stride, plane[y].astype(np.uint8).tobytes())

    def get_plane16(self, addr, stride, w, h):
        """H x W uint16 plane of 16-bit LE values."""
        out = np.zeros((h, w), np.uint16)
        for y in range(h):
            out[y] = np.frombuffer(self.read(addr + y * stride, 2 * w), '<u2')
        return out

    def get_plane8(self, addr, stride, w, h):
        """H x W uint8 plane."""
        out = np.zeros((h, w), np.uint8)
        for y in range(h):
            out[y] = np.frombuffer(self.read(addr + y * stride, w), np.uint8)
        return out

    # WARP GRID

    def put_grid(self, addr, stride, nodes):
        """Store NY x NX x 4 signed 12.4 fields (left x, left y, right x, right y)."""
        nodes = np.asarray(nodes, np.int64)
        for j in range(nodes.shape[0]):
            row = (nodes[j] & 0xFFFF).astype('<u2').tobytes()
            self.write(addr + j * stride, row)

    def get_grid(self, addr, stride, nx, ny):
        """NY x NX x 4 int64 signed 12.4 fields."""
        out = np.zeros((ny, nx, 4), np.int64)
        for j in range(ny):
            row = np.frombuffer(self.read(addr + j * stride, 8 * nx), '<i2')
            out[j] = row.reshape(nx, 4)
        return out
