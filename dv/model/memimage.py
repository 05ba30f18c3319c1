"""Sparse byte memory and the blocked tensor layout."""
import numpy as np

import spec

PAGE = 4096


class Memory:
    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {key: bytearray(page) for key, page in self.pages.items()}
        return other

    def write(self, addr, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            page, index = divmod(addr + offset, PAGE)
            count = min(PAGE - index, len(data) - offset)
            self.pages.setdefault(page, bytearray(PAGE))[index : index + count] = data[offset : offset + count]
            offset += count

    def read(self, addr, count):
        out = bytearray()
        while count:
            page, index = divmod(addr, PAGE)
            step = min(PAGE - index, count)
            block = self.pages.get(page)
            out += block[index : index + step] if block is not None else bytes(step)
            addr += step
            count -= step
        return bytes(out)

    def lines(self, width=spec.AXI_BEAT_BYTES):
        """Every width-aligned line of written pages, in address order."""
        for page in sorted(self.pages):
            data = self.pages[page]
            for offset in range(0, PAGE, width):
                yield page * PAGE + offset, data[offset : offset + width]


def tensor_rows(addr, row_pitch, plane_pitch, blocks, height, width, pixel_bytes):
    """(address, byte count) of every row of pixel blocks of a tensor."""
    for block in range(blocks):
        for row in range(height):
            yield addr + block * plane_pitch + row * row_pitch, width * pixel_bytes


def read_tensor(memory, addr, row_pitch, plane_pitch, blocks, height, width):
    """INT8 tensor [blocks*8, height, width] from the blocked layout."""
    out = np.zeros((blocks, height, width, spec.LANES), dtype=np.int64)
    for block in range(blocks):
        for row in range(height):
            data = memory.read(addr + block * plane_pitch + row * row_pitch, width * spec.LANES)
            out[block, row] = np.frombuffer(data, dtype=np.int8).reshape(width, spec.LANES)
    return out.transpose(0, 3, 1, 2).reshape(blocks * spec.LANES, height, width)


def read_tensor16(memory, addr, row_pitch, plane_pitch, blocks, height, width):
    """FP16 tensor [blocks*8, height, width] of bit patterns from the blocked layout."""
    out = np.zeros((blocks, height, width, spec.LANES), dtype=np.uint16)
    for block in range(blocks):
        for row in range(height):
            data = memory.read(addr + block * plane_pitch + row * row_pitch, width * spec.LANES * 2)
            out[block, row] = np.frombuffer(data, dtype="<u2").reshape(width, spec.LANES)
    return out.transpose(0, 3, 1, 2).reshape(blocks * spec.LANES, height, width)


def tensor_bytes(values):
    """Blocked rows of a tensor [blocks*8, height, width] as bytes[block][row]: INT8 values or FP16 bits (uint16)."""
    lanes, height, width = values.shape
    blocks = lanes // spec.LANES
    data = values.reshape(blocks, spec.LANES, height, width).transpose(0, 2, 3, 1)
    if values.dtype == np.uint16:
        data = np.ascontiguousarray(data).astype("<u2").view(np.uint8)
    else:
        data = data.astype(np.int64).astype(np.int8).view(np.uint8)
    return [[data[block, row].tobytes() for row in range(height)] for block in range(blocks)]


def write_tensor(memory, addr, row_pitch, plane_pitch, values, row_bytes=None):
    """Write a blocked tensor (INT8 values or FP16 bits); row_bytes pads each row with zero bytes."""
    rows = tensor_bytes(values)
    for block, block_rows in enumerate(rows):
        for row, data in enumerate(block_rows):
            if row_bytes is not None:
                data = data + bytes(row_bytes - len(data))
            memory.write(addr + block * plane_pitch + row * row_pitch, data)
