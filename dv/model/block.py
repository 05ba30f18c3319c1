"""Polder-NPU block model"""
import dataclasses

import numpy as np

import layer
import memimage
import spec
from descriptor import Descriptor


class ModelError(Exception):
    """The case asks for something the specification leaves open."""


RESET_REGS = {
    spec.ID: spec.ID_VALUE,
    spec.CTRL: 0,
    spec.STATUS: 0,
    spec.RING_BASE_LO: 0,
    spec.RING_BASE_HI: 0,
    spec.RING_SIZE: 0,
    spec.PROD_IDX: 0,
    spec.CONS_IDX: 0,
    spec.IRQ_STATUS: 0,
    spec.IRQ_ENABLE: 0,
    spec.EVENT: 0,
    spec.ERR_CODE: 0,
    spec.ERR_INDEX: 0,
    spec.ERR_ADDR_LO: 0,
    spec.ERR_ADDR_HI: 0,
}
for _counter in spec.COUNTERS:
    RESET_REGS[_counter] = 0


@dataclasses.dataclass
class Injection:
    is_write: bool
    decerr: bool
    lo: int = 0
    hi: int = 0
    count: int = 0


@dataclasses.dataclass
class Record:
    """A descriptor the model has run."""

    index: int
    desc: Descriptor
    out_bytes: list
    spad_words: list
    synced: bool = False


def tensor_reader(desc):
    return memimage.read_tensor16 if desc.fmt == spec.FMT_FP16 else memimage.read_tensor


def beats(addr, count):
    first = addr // spec.AXI_BEAT_BYTES
    last = (addr + count - 1) // spec.AXI_BEAT_BYTES
    return range(first, last + 1)


def hits(injection, beat):
    lo = beat * spec.AXI_BEAT_BYTES
    return lo < injection.hi and lo + spec.AXI_BEAT_BYTES > injection.lo


class Block:
    """Registers, ring, layers, errors and abort at transaction level.

    A layer runs to completion as soon as the engine may start it. What the
    hardware may or may not have done when software looks (a descriptor in
    flight at an abort or a reset) is kept as uncertain, so such register bits
    are masked and such bytes are never expected.
    """

    def __init__(self, memory):
        self.mem = memory
        self.spad = np.zeros(spec.SPAD_WORDS * spec.SPAD_WORD_BYTES, dtype=np.uint8)
        self.spad_valid = np.zeros(spec.SPAD_WORDS * spec.SPAD_WORD_BYTES, dtype=bool)
        self.written = {}
        self.maybe_written = set()
        self.uncertain = set()
        self.injections = []
        self.records = []
        self.reset()

    # Reset of the block
    def reset(self):
        self.forget_unsynced()
        self.enable = 0
        self.ring_base = 0
        self.ring_size = 0
        self.prod = 0
        self.cons = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.event = 0
        self.err_code = 0
        self.err_index = 0
        self.err_addr = 0
        self.err_addr_mask = (1 << 40) - 1
        self.halted = False
        self.waiting = False
        self.irq_uncertain = 0
        self.event_uncertain = 0
        self.counters_known = True
        self.spad_valid[:] = False

    # Register access
    def ring_mask(self):
        return (1 << self.ring_size) - 1

    def busy_known(self):
        return not any(not record.synced for record in self.records)

    def apb_write(self, addr, data, strb=0xF):
        addr &= 0xFFC
        if addr not in RESET_REGS and addr not in spec.WRITE_ONLY:
            return True
        mask = 0
        for lane in range(4):
            if strb >> lane & 1:
                mask |= 0xFF << (8 * lane)
        data &= mask
        if addr == spec.CTRL:
            if mask & 0xFF:
                self.enable = data & spec.CTRL_ENABLE
            if data & spec.CTRL_CNT_CLEAR:
                self.counters_known = self.busy_known() and not self.waiting and not self.halted
            if data & spec.CTRL_ABORT:
                self.abort()
            if data & spec.CTRL_ERR_CLEAR and self.halted:
                self.halted = False
        elif addr in (spec.RING_BASE_LO, spec.RING_BASE_HI, spec.RING_SIZE):
            if self.enable or self.status_busy():
                return False
            if addr == spec.RING_BASE_LO:
                low = ((self.ring_base & ~mask) | data) & 0xFFFFFF80
                self.ring_base = (self.ring_base & ~0xFFFFFFFF) | low
            elif addr == spec.RING_BASE_HI:
                if mask & 0xFF:
                    self.ring_base = (self.ring_base & 0xFFFFFFFF) | ((data & 0xFF) << 32)
            elif mask & 0xFF:
                self.ring_size = min(data & 0xF, spec.RING_SIZE_MAX)
        elif addr == spec.PROD_IDX:
            value = (self.prod & ~mask) | data
            self.prod = value & 0xFFF & self.ring_mask()
        elif addr == spec.IRQ_STATUS:
            self.irq_status &= ~data
            self.irq_uncertain &= ~data
        elif addr == spec.IRQ_ENABLE:
            if mask & 0xFF:
                self.irq_enable = data & 0x7
        elif addr == spec.EVENT_SET:
            self.event |= data & 0xFF
        elif addr == spec.EVENT_CLR:
            self.event &= ~data & 0xFF
            self.event_uncertain &= ~data
        self.advance()
        return False

    def status_busy(self):
        return self.waiting or not self.busy_known()

    def apb_read(self, addr):
        """(value, mask of known bits, pslverr)."""
        addr &= 0xFFC
        full = 0xFFFFFFFF
        if addr in spec.WRITE_ONLY:
            return 0, 0, False
        if addr not in RESET_REGS:
            return 0, full, True
        if addr in spec.COUNTERS:
            return 0, full if self.counters_known else 0, False
        synced = self.busy_known()
        values = {
            spec.ID: (spec.ID_VALUE, full),
            spec.CTRL: (self.enable, full),
            spec.RING_BASE_LO: (self.ring_base & 0xFFFFFF80, full),
            spec.RING_BASE_HI: (self.ring_base >> 32, full),
            spec.RING_SIZE: (self.ring_size, full),
            spec.PROD_IDX: (self.prod, full),
            spec.CONS_IDX: (self.cons, full if synced else 0),
            spec.IRQ_STATUS: (self.irq_status, (full & ~self.irq_uncertain) if synced else 0),
            spec.IRQ_ENABLE: (self.irq_enable, full),
            spec.EVENT: (self.event, (full & ~self.event_uncertain) if synced else 0),
            spec.ERR_CODE: (self.err_code, full if synced else 0),
            spec.ERR_INDEX: (self.err_index, full if synced else 0),
            spec.ERR_ADDR_LO: (self.err_addr & full, (self.err_addr_mask & full) if synced else 0),
            spec.ERR_ADDR_HI: (self.err_addr >> 32, ((self.err_addr_mask >> 32) | 0xFFFFFF00) if synced else 0),
        }
        if addr == spec.STATUS:
            if not synced:
                return 0, 0, False
            value = spec.STATUS_HALTED if self.halted else 0
            if self.waiting:
                value |= spec.STATUS_EVENT_WAIT | spec.STATUS_BUSY
            # Whether BUSY shows while halted is open in the specification
            known = full & ~spec.STATUS_BUSY if self.halted else full
            return value, known, False
        value, known = values[addr]
        return value, known, False

    def irq_done(self):
        status = self.irq_status & self.irq_enable
        return bool(status & (spec.IRQ_DONE | spec.IRQ_ABORT_DONE))

    def irq_error(self):
        return bool(self.irq_status & self.irq_enable & spec.IRQ_ERROR)

    # Synchronisation with software
    def sync(self, through_irq=False):
        """Software has seen the engine idle, or the interrupt of the last flagged descriptor."""
        last = len(self.records)
        if through_irq:
            flagged = [n for n, record in enumerate(self.records) if record.desc.irq]
            last = flagged[-1] + 1 if flagged else 0
        for record in self.records[:last]:
            record.synced = True

    def forget_unsynced(self):
        """Descriptors that may or may not have run: their effects become uncertain."""
        for record in self.records:
            if record.synced:
                continue
            record.synced = True
            for addr, count in record.out_bytes:
                for byte in range(addr, addr + count):
                    self.maybe_written.add(byte)
                    self.uncertain.add(byte)
                    self.written.pop(byte, None)
            for first, last in record.spad_words:
                self.spad_valid[first * 16 : (last + 1) * 16] = False
            if record.desc.irq:
                self.irq_uncertain |= spec.IRQ_DONE
            self.event_uncertain |= record.desc.event_set | record.desc.event_wait

    # Abort
    def abort(self):
        self.forget_unsynced()
        self.cons = self.prod
        self.halted = False
        self.waiting = False
        self.irq_status |= spec.IRQ_ABORT_DONE

    # Error injection, as the testbench memory model applies it
    def inject_range(self, is_write, decerr, lo, hi):
        self.injections.append(Injection(is_write, decerr, lo, hi))

    def inject_count(self, is_write, decerr, count):
        if count != 1 or not self.busy_known() or self.waiting:
            raise ModelError("only a count of 1 on an idle engine names a known burst")
        self.injections.append(Injection(is_write, decerr, count=count))

    def clear_injections(self):
        self.injections = []

    def take_count(self, is_write):
        for injection in self.injections:
            if injection.count and injection.is_write == is_write:
                self.injections.remove(injection)
                return injection
        return None

    def read_error(self, must, may):
        """Error of a descriptor's reads: (injection, beat) or None.

        must holds beats certainly read, may every beat that might be read.
        """
        found = []
        for injection in self.injections:
            if injection.is_write or injection.count:
                continue
            sure = [beat for beat in must if hits(injection, beat)]
            maybe = [beat for beat in may if hits(injection, beat)]
            if maybe and not sure:
                raise ModelError(f"read injection {injection.lo:#x} may or may not be read")
            if sure:
                found.append((injection, sure))
        if not found:
            return None
        if len(found) > 1 or len(found[0][1]) > 1:
            raise ModelError("several read errors of one descriptor: the first is timing dependent")
        return found[0][0], found[0][1][0]

    # The engine
    def advance(self):
        self.waiting = False
        while self.enable and not self.halted and not self.waiting and self.cons != self.prod:
            if not self.run_next():
                break

    def fail(self, code, addr, addr_mask=(1 << 40) - 1, check=0):
        self.err_code = code | (check << 8)
        self.err_index = self.cons
        self.err_addr = addr & addr_mask
        self.err_addr_mask = addr_mask
        self.halted = True
        self.irq_status |= spec.IRQ_ERROR

    def run_next(self):
        index = self.cons
        self.counters_known = False
        ring_addr = self.ring_base + spec.DESC_BYTES * index

        # Fetch
        counted = self.take_count(False)
        fetch_beats = list(beats(ring_addr, spec.DESC_BYTES))
        if counted is not None:
            self.fail(spec.ERR_FETCH_DECERR if counted.decerr else spec.ERR_FETCH_SLVERR, ring_addr)
            return False
        # The fetch is one burst, so any hit on it is one error
        for injection in self.injections:
            if not injection.is_write and not injection.count and any(hits(injection, b) for b in fetch_beats):
                self.fail(spec.ERR_FETCH_DECERR if injection.decerr else spec.ERR_FETCH_SLVERR, ring_addr)
                return False
        desc = Descriptor.unpack(self.mem.read(ring_addr, spec.DESC_BYTES))

        # Wait for events and consume them
        if desc.event_wait & ~self.event:
            self.waiting = True
            return False
        self.event &= ~desc.event_wait

        # Check once the waits are met, so an invalid descriptor has consumed its flags
        check = desc.check()
        if check:
            self.fail(spec.ERR_INVALID, ring_addr, check=check)
            return False

        # Loads
        must, may = self.load_beats(desc)
        error = self.read_error(must, may)
        if error is not None:
            injection, beat = error
            self.fail(spec.ERR_RD_DECERR if injection.decerr else spec.ERR_RD_SLVERR, beat * spec.AXI_BEAT_BYTES)
            return False

        # Compute
        x = self.read_input(desc)
        weights = self.mem.read(desc.wgt_addr, self.weight_bytes(desc))
        params = self.mem.read(desc.par_addr, desc.ob * spec.LANES * spec.PAR_RECORD_BYTES)
        res = None
        if desc.res:
            res_rows = memimage.tensor_rows(
                desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch, desc.ob, desc.out_h, desc.out_w, desc.pixel_bytes
            )
            self.check_defined(res_rows)
            res = tensor_reader(desc)(
                self.mem, desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch, desc.ob, desc.out_h, desc.out_w
            )
        out = layer.run_layer(desc, x, weights, params, res)

        # Regions are scratch space of the layer
        spad_words = [Descriptor.region_extent(region) for region in desc.filled_regions().values()]
        for first, last in spad_words:
            self.spad_valid[first * 16 : (last + 1) * 16] = False

        # Stores
        out_bytes = []
        if desc.dst_spad:
            self.store_spad(desc, out)
            spad_words += list(desc.spad_tensors().values())
        else:
            out_bytes = list(
                memimage.tensor_rows(
                    desc.out_addr,
                    desc.out_row_pitch,
                    desc.out_plane_pitch,
                    desc.ob,
                    desc.final_h,
                    desc.final_w,
                    desc.pixel_bytes,
                )
            )
            if self.store_error(desc, out_bytes):
                return False
            rows = memimage.tensor_bytes(out)
            for block in range(desc.ob):
                for row in range(desc.final_h):
                    addr = desc.out_addr + block * desc.out_plane_pitch + row * desc.out_row_pitch
                    self.write_mem(addr, rows[block][row])

        # Completion
        self.records.append(Record(index, desc, out_bytes, spad_words))
        self.cons = (self.cons + 1) & self.ring_mask()
        if desc.irq:
            self.irq_status |= spec.IRQ_DONE
        self.event |= desc.event_set
        return True

    def store_error(self, desc, out_bytes):
        out_beats = sorted({beat for addr, count in out_bytes for beat in beats(addr, count)})
        counted = self.take_count(True)
        hit = []
        injection = counted
        if counted is not None:
            hit = out_beats
        else:
            for candidate in self.injections:
                if candidate.is_write and not candidate.count:
                    found = [beat for beat in out_beats if hits(candidate, beat)]
                    if found:
                        if injection is not None and injection.decerr != candidate.decerr:
                            raise ModelError("two write injections of different kinds hit one descriptor")
                        injection = candidate
                        hit += found
        if injection is None:
            return False
        # A burst with an error response leaves the testbench memory unchanged, so
        # only when every output beat errs is the memory known to be untouched.
        if counted is not None or len(set(hit)) < len(out_beats):
            for addr, count in out_bytes:
                for byte in range(addr, addr + count):
                    self.maybe_written.add(byte)
                    self.uncertain.add(byte)
        first = min(hit) * spec.AXI_BEAT_BYTES
        last = max(hit) * spec.AXI_BEAT_BYTES
        mask = ((1 << 40) - 1) & ~(spec.AXI_BEAT_BYTES - 1)
        while (first & mask) != (last & mask):
            mask = (mask << 1) & ((1 << 40) - 1)
        mask |= spec.AXI_BEAT_BYTES - 1
        self.fail(spec.ERR_WR_DECERR if injection.decerr else spec.ERR_WR_SLVERR, first, mask)
        return True

    def weight_bytes(self, desc):
        return desc.weight_bytes

    def load_beats(self, desc):
        """Beats certainly read, and every beat that may be read, by the layer's loads."""
        must, may = [], []
        spans = [(desc.wgt_addr, self.weight_bytes(desc)), (desc.par_addr, desc.ob * spec.LANES * 16)]
        if not desc.src_spad:
            spans.append((desc.in_addr, desc.in_w * desc.pixel_bytes))
            for addr, count in memimage.tensor_rows(
                desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch, desc.ib, desc.in_h, desc.in_w, desc.pixel_bytes
            ):
                may += beats(addr, count)
        if desc.res:
            spans.append((desc.res_addr, desc.out_w * desc.pixel_bytes))
            for addr, count in memimage.tensor_rows(
                desc.res_addr,
                desc.res_row_pitch,
                desc.res_plane_pitch,
                desc.ob,
                desc.out_h,
                desc.out_w,
                desc.pixel_bytes,
            ):
                may += beats(addr, count)
        # Every weight and parameter byte is read, so each of their beats is certain
        for number, (addr, count) in enumerate(spans):
            if number < 2:
                must += beats(addr, count)
            else:
                must.append(addr // spec.AXI_BEAT_BYTES)
            may += beats(addr, count)
        return must, may

    def check_defined(self, rows):
        if not self.uncertain:
            return
        for addr, count in rows:
            if any(byte in self.uncertain for byte in range(addr, addr + count)):
                raise ModelError(f"a layer reads memory at {addr:#x} whose contents are undefined")

    def read_input(self, desc):
        if not desc.src_spad:
            rows = memimage.tensor_rows(
                desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch, desc.ib, desc.in_h, desc.in_w, desc.pixel_bytes
            )
            self.check_defined(rows)
            return tensor_reader(desc)(
                self.mem, desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch, desc.ib, desc.in_h, desc.in_w
            )
        if (desc.in_addr | desc.in_row_pitch | desc.in_plane_pitch) & 0xF:
            raise ModelError("a scratchpad source needs 16-byte address and pitches")
        base = desc.in_addr & 0xFFFFF
        spad = memimage.Memory()
        for addr, count in memimage.tensor_rows(
            base, desc.in_row_pitch, desc.in_plane_pitch, desc.ib, desc.in_h, desc.in_w, desc.pixel_bytes
        ):
            if addr + count > self.spad.size or not self.spad_valid[addr : addr + count].all():
                raise ModelError(f"a layer reads scratchpad byte {addr:#x} whose contents are undefined")
            spad.write(addr, self.spad[addr : addr + count].tobytes())
        return tensor_reader(desc)(spad, base, desc.in_row_pitch, desc.in_plane_pitch, desc.ib, desc.in_h, desc.in_w)

    def store_spad(self, desc, out):
        if (desc.out_addr | desc.out_row_pitch | desc.out_plane_pitch) & 0xF:
            raise ModelError("a scratchpad destination needs 16-byte address and pitches")
        base = desc.out_addr & 0xFFFFF
        row_bytes = desc.words_per_row(desc.final_w) * 16
        rows = memimage.tensor_bytes(out)
        for block in range(desc.ob):
            for row in range(desc.final_h):
                addr = base + block * desc.out_plane_pitch + row * desc.out_row_pitch
                data = rows[block][row] + bytes(row_bytes - len(rows[block][row]))
                if addr + row_bytes > self.spad.size:
                    raise ModelError("a scratchpad destination runs past the scratchpad")
                self.spad[addr : addr + row_bytes] = np.frombuffer(data, dtype=np.uint8)
                self.spad_valid[addr : addr + row_bytes] = True

    def write_mem(self, addr, data):
        self.mem.write(addr, data)
        for byte in range(addr, addr + len(data)):
            self.written[byte] = self.written.get(byte, 0) + 1
            self.uncertain.discard(byte)

    # Write bookkeeping of the testbench
    def mark_writes(self):
        self.written = {}
        self.maybe_written = set()

    def expected_writes(self):
        """Bytes written since the last mark, each exactly once, as {address: value}."""
        if self.maybe_written:
            raise ModelError(f"{len(self.maybe_written)} bytes may or may not have been written since the mark")
        twice = [addr for addr, count in self.written.items() if count != 1]
        if twice:
            raise ModelError(f"byte {min(twice):#x} is written more than once since the mark")
        return {addr: self.mem.read(addr, 1)[0] for addr in sorted(self.written)}
