"""Transaction-level model of the block: registers, ingest, banks and output."""

import numpy as np

from . import algo
from . import fixed

ID_VALUE = 0x54434531
VERSION_VALUE = 0x00010000

CAUSE_STREAMS = 1
CAUSE_TONE_GAP = 2
CAUSE_TONE_DUP = 3
CAUSE_EARLY_LAST = 4
CAUSE_MISSING_LAST = 5
CAUSE_TRUNCATED = 6
CAUSE_NO_BANK = 7

IRQ_DONE = 1
IRQ_ABORT = 2
IRQ_DROP = 4
IRQ_LOW_CONF = 8
IRQ_STRAY = 16

# shadow registers: address, writable mask, reset value
SHADOW = {
    0x010: (0x00033337, 0x00023330),
    0x014: (0x003FFFFF, 0x00000100),
    0x018: (0x00FFFFFF, 0x00180600),
    0x01C: (0x00FFFFFF, 0x00000000),
    0x020: (0x0000FFFF, 0x00000000),
    0x024: (0x0000FFFF, 0x00006CA0),
    0x028: (0x000000FF, fixed.GAMMA_RESET),
}
for _word in range(16):
    SHADOW[0x100 + 4 * _word] = (0xFFFFFFFF, 0)
for _word in range(32):
    SHADOW[0x200 + 4 * _word] = (0xFFFFFFFF, 0)

COUNTER_BASE = 0x040
COUNTER_NAMES = ["STREAMS", "TONE_GAP", "TONE_DUP", "EARLY_LAST", "MISSING_LAST", "TRUNCATED",
                 "NO_BANK", "STRAY", "SAT", "ERASED", "EXCISED", "LOW_CONF", "OUT_SAT", "PACKETS"]
COUNTER_MAX = (1 << 32) - 1

READ_ONLY = {0x000, 0x004, 0x00C, 0x038, 0x03C} | {COUNTER_BASE + 4 * i for i in range(14)}


def config_from_registers(regs):
    cfg0, cfg1, cfg2 = regs[0x010], regs[0x014], regs[0x018]
    scale = (cfg1 >> 16) & 0x3F
    if scale >= 32:
        scale -= 64
    return algo.Config(
        n_log=cfg0 & 3, cp_eighth=bool(cfg0 >> 2 & 1), nrx=(cfg0 >> 4 & 3) + 1,
        nss=(cfg0 >> 8 & 3) + 1, nsym=(cfg0 >> 12 & 3) + 1, niter=(cfg0 >> 16 & 3) + 1,
        precursor=cfg1 & 0xFF, lmin=cfg1 >> 8 & 0xFF, out_scale=scale,
        beta=cfg2 & 0xFFFF, long_ratio=cfg2 >> 16 & 0xFF,
        gamma=regs[0x028] & 0xFF,
        sigma2_floor=fixed.float_from_bits(regs[0x01C]), idle_limit=regs[0x020] & 0xFFFF,
        cover=regs[0x024] & 0xFFFF,
        tone_map=[regs[0x100 + 4 * w] for w in range(16)],
        training=[regs[0x200 + 4 * w] for w in range(32)])


def merge(old, data, strb):
    value = old
    for byte in range(4):
        if strb >> byte & 1:
            mask = 0xFF << (8 * byte)
            value = (value & ~mask) | (data & mask)
    return value


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


class Packet:
    """A packet that passed ingest, waiting for or leaving the output."""

    def __init__(self, seq, cfg, bank):
        self.seq = seq
        self.cfg = cfg
        self.bank = bank
        size = cfg.size
        self.yi = np.zeros((cfg.nsym, 4, size), dtype=np.int64)
        self.yq = np.zeros((cfg.nsym, 4, size), dtype=np.int64)
        self.erase = np.zeros((cfg.nsym, 4, size), dtype=bool)
        self.result = None
        self.beats = None


class Block:
    """The block as the testbench sees it, one transaction at a time."""

    def __init__(self, excision_en=True, num_banks=2):
        self.excision_en = excision_en
        self.num_banks = num_banks
        self.reset()

    # Reset

    def reset(self):
        self.shadow = {addr: reset for addr, (_, reset) in SHADOW.items()}
        self.active = dict(self.shadow)
        self.irq_status = 0
        self.irq_enable = 0
        self.last_cause = 0
        self.seq = 0
        self.counters = [0] * 14
        self.banks = [None] * self.num_banks
        self.in_packet = None
        self.discarding = False
        self.idle = 0
        self.outbox = []

    # Registers

    def _count(self, name, amount=1):
        index = COUNTER_NAMES.index(name)
        self.counters[index] = min(self.counters[index] + amount, COUNTER_MAX)

    def valid_address(self, addr):
        return (addr in SHADOW or addr in READ_ONLY
                or addr in (0x008, 0x030, 0x034))

    def read(self, addr):
        """Returns (data, error)."""
        addr &= 0xFFC
        if not self.valid_address(addr):
            return 0, 1
        if addr in SHADOW:
            return self.shadow[addr], 0
        if addr == 0x000:
            return ID_VALUE, 0
        if addr == 0x004:
            return VERSION_VALUE, 0
        if addr == 0x008:
            return 0, 0
        if addr == 0x00C:
            raise ValueError("STATUS depends on timing; poll it with a mask")
        if addr == 0x030:
            return self.irq_status, 0
        if addr == 0x034:
            return self.irq_enable, 0
        if addr == 0x038:
            return self.last_cause, 0
        if addr == 0x03C:
            return self.seq, 0
        return self.counters[(addr - COUNTER_BASE) // 4], 0

    def write(self, addr, data, strb=0xF):
        """Returns the PSLVERR value of the write."""
        addr &= 0xFFC
        if not self.valid_address(addr) or addr in READ_ONLY:
            return 1
        if addr == 0x008:
            act = data & strobe_mask(strb)
            if act & 2:
                self.counters = [0] * 14
            if act & 1:
                self.active = dict(self.shadow)
            return 0
        if addr == 0x030:
            self.irq_status &= ~(data & strobe_mask(strb)) & 0x1F
            return 0
        if addr == 0x034:
            self.irq_enable = merge(self.irq_enable, data, strb) & 0x1F
            return 0
        mask, _ = SHADOW[addr]
        value = merge(self.shadow[addr], data, strb) & mask
        if addr == 0x014:
            precursor, lmin = value & 0xFF, value >> 8 & 0xFF
            if precursor > 128 or lmin == 0 or lmin > 128:
                return 1
        if addr == 0x01C:
            mant = value & 0xFFFF
            if mant != 0 and not mant & 0x8000:
                return 1
        self.shadow[addr] = value
        return 0

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def status_known(self):
        """STATUS when every bank is FREE, else None."""
        return 0 if all(b is None for b in self.banks) and self.in_packet is None else None

    # Ingest

    def _abort(self, cause, tlast):
        if cause == CAUSE_NO_BANK:
            self.irq_status |= IRQ_DROP
        else:
            self.irq_status |= IRQ_ABORT
        self.last_cause = cause
        self._count(COUNTER_NAMES[cause - 1])
        if self.in_packet is not None:
            self.banks[self.in_packet.bank] = None
            self.in_packet = None
        self.discarding = not tlast
        self.idle = 0

    def idle_cycles(self, cycles):
        """Cycles with no beat; the caller keeps them clear of the limit."""
        packet = self.in_packet
        if packet is None or packet.cfg.idle_limit == 0:
            return
        self.idle += cycles
        if self.idle >= packet.cfg.idle_limit:
            self._abort(CAUSE_TRUNCATED, False)

    def idle_margin(self):
        """Idle cycles left before the limit, or None when no limit runs."""
        packet = self.in_packet
        if packet is None or packet.cfg.idle_limit == 0:
            return None
        return packet.cfg.idle_limit - self.idle

    def beat(self, tuser, tlast, tdata):
        """One accepted input beat. Returns an event string for the script comments."""
        sop = tuser & 1
        index = tuser >> 1 & 0x1FF
        event = ""

        if self.in_packet is not None and sop:
            self._abort(CAUSE_TRUNCATED, False)
            event = "TRUNCATED "
        if self.discarding:
            if not sop:
                self.discarding = not tlast
                return event + "discard"
            self.discarding = False

        if self.in_packet is None:
            if not sop:
                self._count("STRAY")
                self.irq_status |= IRQ_STRAY
                return event + "stray"
            cfg = config_from_registers(self.active)
            if cfg.conflict():
                self._abort(CAUSE_STREAMS, tlast)
                return event + "STREAMS"
            free = [b for b in range(self.num_banks) if self.banks[b] is None]
            if not free:
                self._abort(CAUSE_NO_BANK, tlast)
                return event + "NO_BANK"
            packet = Packet(self.seq, cfg, free[0])
            self.seq = (self.seq + 1) & 0xFFFF
            self.banks[free[0]] = packet
            self.in_packet = packet
            self.symbol = 0
            self.expected = 0
            event += "claim bank %d seq %d " % (free[0], packet.seq)

        packet = self.in_packet
        self.idle = 0
        cfg = packet.cfg
        if index > self.expected:
            self._abort(CAUSE_TONE_GAP, tlast)
            return event + "TONE_GAP"
        if index < self.expected:
            self._abort(CAUSE_TONE_DUP, tlast)
            return event + "TONE_DUP"
        final = self.symbol == cfg.nsym - 1 and index == cfg.size - 2
        if tlast and not final:
            self._abort(CAUSE_EARLY_LAST, tlast)
            return event + "EARLY_LAST"
        if final and not tlast:
            self._abort(CAUSE_MISSING_LAST, tlast)
            return event + "MISSING_LAST"

        # store the two tones
        for a in range(4):
            for t in range(2):
                lane = 2 * a + t
                word = tdata >> (24 * lane)
                packet.yi[self.symbol, a, index + t] = _signed(word & 0xFFF, 12)
                packet.yq[self.symbol, a, index + t] = _signed(word >> 12 & 0xFFF, 12)
                packet.erase[self.symbol, a, index + t] = bool(tuser >> (10 + lane) & 1)
        self.expected += 2
        if self.expected == cfg.size:
            self.expected = 0
            self.symbol += 1
        if final:
            self.in_packet = None
            self._finish(packet)
            return event + "complete"
        return event.strip()

    def _finish(self, packet):
        packet.result = algo.estimate_packet(packet.cfg, packet.yi, packet.yq, packet.erase,
                                             self.excision_en)
        packet.beats = output_beats(packet)
        self.outbox.append(packet)

    # Output

    def pending(self):
        return len(self.outbox)

    def drain(self, count=None):
        """The first `count` queued packets leave the output; returns them."""
        count = len(self.outbox) if count is None else count
        gone, self.outbox = self.outbox[:count], self.outbox[count:]
        for packet in gone:
            self.banks[packet.bank] = None
            result = packet.result
            cfg = packet.cfg
            nlinks = cfg.nrx * cfg.nss
            low = sum(1 for link in result["links"][:nlinks] if link["flags"])
            self._count("SAT", min(result["saturated"], 0xFFFF))
            self._count("ERASED", min(result["erased"], 0xFFFF))
            self._count("EXCISED", sum(link["excised"] for link in result["links"]))
            self._count("LOW_CONF", low)
            self._count("OUT_SAT", result["out_saturated"])
            self._count("PACKETS")
            self.irq_status |= IRQ_DONE
            if low:
                self.irq_status |= IRQ_LOW_CONF
        return gone


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def header_words(packet):
    cfg = packet.cfg
    result = packet.result
    beat0 = (packet.seq | cfg.n_log << 16 | int(cfg.cp_eighth) << 18 | (cfg.nrx - 1) << 19
             | (cfg.nss - 1) << 21 | (cfg.nsym - 1) << 23 | (cfg.niter - 1) << 25
             | cfg.precursor << 32 | cfg.lmin << 40 | min(result["saturated"], 0xFFFF) << 48
             | min(result["erased"], 0xFFFF) << 64 | result["used"] << 80)
    beat1 = 0
    for a in range(cfg.nrx):
        beat1 |= fixed.float_to_bits(result["noise"][a]) << (32 * a)
        beat1 |= min(result["flagged"][a], 0xFF) << (32 * a + 24)
    records = []
    for link in result["links"]:
        records.append(link["taps"] | link["flags"] << 8 | link["excised"] << 12)
    links = [0, 0, 0, 0]
    for l, record in enumerate(records):
        links[l // 4] |= record << (32 * (l % 4))
    return [beat0, beat1] + links


def output_beats(packet):
    """Every output beat of a packet as (tuser, tlast, tdata)."""
    cfg = packet.cfg
    result = packet.result
    out = [[1 | beat << 1, 0, word] for beat, word in enumerate(header_words(packet))]
    nlinks = cfg.nrx * cfg.nss
    per_tone = (nlinks + 3) // 4
    mask16 = 0xFFFF
    links = result["links"]
    for k in np.flatnonzero(cfg.used()):
        for j in range(per_tone):
            tdata = 0
            for i in range(4):
                l = 4 * j + i
                if l >= nlinks:
                    continue
                oi = int(links[l]["out_i"][k]) & mask16
                oq = int(links[l]["out_q"][k]) & mask16
                tdata |= (oi | oq << 16) << (32 * i)
            out.append([j << 1 | int(k) << 4, 0, tdata])
    out[-1][1] = 1
    return out
