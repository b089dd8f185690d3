"""Turns a case file into a testbench script and the expected output packets."""

import argparse
import json
import os
import sys

import numpy as np

from . import fixed
from . import packet as block_model
from . import stim

BUILDS = {
    "default": dict(excision_en=True, num_banks=2),
    "no_excision": dict(excision_en=False, num_banks=2),
    "one_bank": dict(excision_en=True, num_banks=1),
}

REGISTER_NAMES = {
    "ID": 0x000, "VERSION": 0x004, "CTRL": 0x008, "STATUS": 0x00C, "CFG0": 0x010, "CFG1": 0x014,
    "CFG2": 0x018, "SIGMA2_FLOOR": 0x01C, "IDLE_LIMIT": 0x020, "COVER": 0x024, "CFG3": 0x028,
    "IRQ_STATUS": 0x030, "IRQ_ENABLE": 0x034, "LAST_CAUSE": 0x038, "SEQ": 0x03C,
}
for _i, _name in enumerate(block_model.COUNTER_NAMES):
    REGISTER_NAMES["CNT_" + _name] = block_model.COUNTER_BASE + 4 * _i

PACKET_COUNTERS = range(0x060, 0x078, 4)
IDLE_GUARD = 4
SETTLE_CYCLES = 4
CTRL = 0x008
IRQ_STATUS = 0x030
CLEAR_COUNTERS = 2
STRAY_COUNTER = block_model.COUNTER_NAMES.index("STRAY")
CAUSE_NAMES = block_model.COUNTER_NAMES[:block_model.CAUSE_NO_BANK]

# Script commands that take no edges, and those whose length has no bound
UNTIMED = {"#", "SINK", "LATSTART", "TRACECHECK", "APBWSYNC", "APBRSYNC", "SYNCLAST"}
UNBOUNDED = {"POLL", "WAITOUT", "LATCHECK", "TRACE", "APBWRESET", "APBRRESET", "END"}
LEAVE_MARGIN = 2
SYNC_SLACK = 16

LINK_FLAGS = dict(NOISE_ONLY=fixed.FLAG_NOISE_ONLY, LONG=fixed.FLAG_LONG, EXCESS=fixed.FLAG_EXCESS,
                  NO_TONES=fixed.FLAG_NO_TONES)


class CaseError(Exception):
    pass


def number(value):
    if isinstance(value, str):
        if value in REGISTER_NAMES:
            return REGISTER_NAMES[value]
        return int(value, 0)
    return int(value)


class Generator:
    def __init__(self, case, build):
        self.case = case
        self.block = block_model.Block(**BUILDS[build])
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.lines = []
        self.expected = []
        self.pending = []
        self.resets = 0
        self.received = 0
        self.sink = 100
        self.output_cut = False
        self.last_causes = 0
        self.bank_doubt = False
        self.last_packet = None
        self.last_label = ""
        self.misses = []

    # Script lines

    def emit(self, line):
        self.lines.append(line)

    def settle(self):
        """Lets an input beat's events reach the registers before a read or an IRQ check."""
        if self.lines and self.lines[-1].startswith("BEAT"):
            self.idle(SETTLE_CYCLES)

    def comment(self, text):
        self.emit("# " + text)

    def apb_write(self, addr, data, strb=0xF, expect_err=None):
        err = self.block.write(addr, data, strb)
        if self.block.in_packet is not None:
            self._apb_inside_packet()
        if expect_err is not None and expect_err != err:
            raise CaseError("write %03x: case expects PSLVERR %d, model gives %d" % (addr, expect_err, err))
        self.emit("APBW %03x %08x %x %d" % (addr, data & 0xFFFFFFFF, strb, err))
        self.check_clear("write of %03x" % addr, addr, data, strb)

    def apb_read(self, addr, check_mask=0xFFFFFFFF):
        addr &= 0xFFC
        self.settle()
        if addr == 0x00C:
            status = self.block.status_known()
            if status is None:
                raise CaseError("STATUS read while a bank is busy; use poll")
            self.emit("APBR 00c %08x ffffffff 0" % status)
            return
        data, err = self.block.read(addr)
        mask = 0 if err else check_mask
        uncertain = self.pending and self.sink > 0
        if addr in PACKET_COUNTERS and uncertain:
            raise CaseError("packet counter read while packets may still leave")
        if addr == 0x030 and uncertain:
            mask &= ~(block_model.IRQ_DONE | block_model.IRQ_LOW_CONF)
        if self.block.in_packet is not None:
            self._apb_inside_packet()
        self.emit("APBR %03x %08x %08x %d" % (addr, data & mask, mask, err))

    def register_now(self, addr, mask=0xFFFFFFFF):
        """A register's value in the model now, with STATUS taken from the banks it knows."""
        addr &= 0xFFC
        if addr != 0x00C:
            return self.block.read(addr)
        if self.bank_doubt:
            raise CaseError("STATUS read while the bank numbers depend on when a packet left the "
                            "output")
        block = self.block
        value = known = 0
        for bank in range(2):
            field = 7 << (3 * bank)
            if bank >= block.num_banks or block.banks[bank] is None:
                known |= field
            elif block.banks[bank] is block.in_packet:
                value |= 1 << (3 * bank)
                known |= field
        if mask & ~known:
            raise CaseError("STATUS read of a bank that waits for processing or the output")
        return value, 0

    def _apb_inside_packet(self):
        margin = self.block.idle_margin()
        if margin is not None and margin < 1000:
            raise CaseError("APB access inside a packet with a short IDLE_LIMIT")

    # a reset from op_reset that the source meets with a beat on the bus
    held_reset = None

    def beat(self, tuser, tlast, tdata):
        if self.held_reset is not None:
            return self.beat_through_reset(tuser, tlast, tdata)
        block = self.block
        if block.in_packet is None and all(bank is None for bank in block.banks):
            self.bank_doubt = False
        gone = self.may_have_left(SYNC_SLACK) if tuser & 1 and self.pending else []
        event = block.beat(tuser, tlast, tdata)
        self.emit("BEAT %05x %d %048x" % (tuser, tlast, tdata))
        words = event.split()
        self.last_causes = sum(1 for word in words if word in CAUSE_NAMES)

        # a packet that may have left frees a lower bank than the model's claim
        if "claim" in words:
            claimed = int(words[words.index("claim") + 2])
            if any(entry["bank"] < claimed for entry in gone):
                self.bank_doubt = True
        return event

    def beat_through_reset(self, tuser, tlast, tdata):
        """The beats right after a RESETHOLD line.

        A lost beat completes on the first reset edge, where the reset wins,
        so the model never sees it. The held beat is taken at the second edge
        after the reset and acts as any other beat.
        """
        hold = self.held_reset
        between = [line for line in self.lines[hold["position"] + 1:] if not line.startswith("#")]
        if len(between) != hold["sent"]:
            raise CaseError("'%s' comes between a reset and the beat the source holds through it"
                            % between[hold["sent"]])
        self.emit("BEAT %05x %d %048x" % (tuser, tlast, tdata))
        self.last_causes = 0
        if hold["sent"] < hold["lost"]:
            hold["sent"] += 1
            return "lost"
        self.held_reset = None
        event = self.block.beat(tuser, tlast, tdata)
        self.last_causes = sum(1 for word in event.split() if word in CAUSE_NAMES)
        return event

    # Packets that may have left

    def ready_edges(self, entry):
        """Edges since a packet's last beat at which the sink may have taken one of its beats.

        This is an upper bound, or None after a command of unbounded length
        with the sink on. A TLAST beat held by SYNCLAST keeps every packet
        behind it in the block up to the next BEAT, and the sink's draw for
        the edge after a SINK command was made at the old percent.
        """
        sink = entry["sink"]
        hold = False
        sync = None
        edges = 0
        for index in range(entry["start"], len(self.lines)):
            words = self.lines[index].split()
            command = words[0]
            if command == "SINK":
                if sink and not int(words[1]) and not hold:
                    edges += 1
                sink = int(words[1])
                continue
            if command == "SYNCLAST":
                hold = True
                continue
            if command in ("APBWSYNC", "APBRSYNC"):
                sync = int(words[-1]) - (2 if command == "APBRSYNC" else 0)
                continue
            if command in UNTIMED or command.startswith("#"):
                continue

            if command == "BEAT":
                # a synchronized access waits on one side and ends on the other
                cycles = 1
                if sync is not None:
                    write_wait = -sync - 1 if sync < -1 else 0
                    beat_wait = sync + 1 if sync > -1 else 0
                    cycles = max(write_wait + 2, beat_wait + 1)
                    if hold:
                        cycles -= beat_wait + 1
                elif hold:
                    cycles = 0
                hold = False
                sync = None
            elif command == "LATCHECK" and entry.get("latcheck") == index:
                # ends when the packet's own header beat 0 is valid, or an older one's
                cycles = 3
            elif command in UNBOUNDED:
                cycles = None
            elif command in ("IDLE", "RESET"):
                cycles = int(words[1])
            elif command in ("APBW", "APBR"):
                cycles = 2
            elif command == "IRQ":
                cycles = 1
            else:
                cycles = None
            if hold or not sink:
                continue
            if cycles is None:
                return None
            edges += cycles
        return edges

    def may_have_left(self, extra=0):
        """The pending packets that may have left the output by now, oldest first.

        A packet leaves at its TLAST handshake. After its last input beat it
        needs one edge with the sink ready for each of its beats, and packets
        leave in order, so the first packet that is surely inside keeps every
        later one inside too. `extra` adds edges still to come.
        """
        gone = []
        for entry in self.pending:
            edges = self.ready_edges(entry)
            if edges is not None and edges + extra + LEAVE_MARGIN < len(entry["beats"]):
                break
            gone.append(entry)
        return gone

    def check_clear(self, what, addr, data, strb):
        """Refuses a counter or status clear that a packet may or may not have reached.

        The model lets a packet leave at the next WAITOUT, after the clear.
        The check runs once the write is in the script, so it counts the
        edges up to the one that completes it.
        """
        acts = data & block_model.strobe_mask(strb)
        if addr == CTRL and acts & CLEAR_COUNTERS:
            name = "CLEAR_COUNTERS"
        elif addr == IRQ_STATUS and acts & (block_model.IRQ_DONE | block_model.IRQ_LOW_CONF):
            name = "a clear of DONE or LOW_CONF"
        else:
            return
        gone = self.may_have_left()
        if addr == IRQ_STATUS and not acts & block_model.IRQ_DONE:
            gone = [entry for entry in gone if entry["low_conf"]]
        if gone:
            raise CaseError("%s: %s while the packet with sequence number %d may already have "
                            "left the output, so its marks may land before or after the clear"
                            % (what, name, gone[0]["seq"]))

    def sync_read_mask(self, addr, mask, extra=SYNC_SLACK):
        """The bits of a synchronized read that no packet's departure can change.

        A packet counter read is refused, and DONE and LOW_CONF are left out,
        while a packet may leave before the edge that the read sees.
        """
        addr &= 0xFFC
        gone = self.may_have_left(extra)
        if gone and addr in PACKET_COUNTERS:
            raise CaseError("synchronized read of packet counter %03x while the packet with sequence "
                            "number %d may leave the output" % (addr, gone[0]["seq"]))
        if gone and addr == IRQ_STATUS:
            mask &= ~(block_model.IRQ_DONE | block_model.IRQ_LOW_CONF)
        return mask

    def check_reset(self, step):
        """Refuses a reset that a packet in the block may have escaped.

        The scoreboard counts a packet whose TLAST beat left before the
        reset, so a later WAITOUT would end one packet early.
        """
        if self.pending and self.sink > 0 and not step.get("cuts_output", False):
            raise CaseError("reset with packets in flight and a running sink")
        gone = self.may_have_left(1)
        if gone:
            raise CaseError("reset: the packet with sequence number %d may already have left the "
                            "output, so the testbench may count it before the reset" % gone[0]["seq"])

    # Synchronized writes

    def sync_prepare(self, sync):
        """Reads a write tied to the next beat, and acts the part that goes first.

        The write completes `offset` edges before the beat. Any effect but a
        counter or status clear is taken before the beat when the write
        completes on the beat's edge or earlier, and after it otherwise.
        """
        addr, data = number(sync["addr"]), number(sync["data"])
        strb, offset = number(sync.get("strb", 15)), int(sync["offset"])
        write = dict(addr=addr, data=data, strb=strb, offset=offset, err=0, plain=data,
                     clear=False, w1c=0)
        acts = data & block_model.strobe_mask(strb)
        if addr == CTRL:
            write["plain"] = data & ~CLEAR_COUNTERS
            write["clear"] = bool(acts & CLEAR_COUNTERS)
        elif addr == IRQ_STATUS:
            write["plain"] = None
            write["w1c"] = acts & 0x1F
        if write["plain"] is not None and offset >= 0:
            write["err"] = self.block.write(addr, write["plain"], strb)
        return write

    def release_events(self):
        """Lets the oldest packet leave on the coming beat's edge.

        Returns the registers before it left and its marks, as events of the
        beat's own edge, for a synchronized write on that beat.
        """
        block = self.block
        counters, status = list(block.counters), block.irq_status
        block.irq_status = 0
        block.drain(1)
        marks = block.irq_status
        block.irq_status = status | marks
        counter_events = {index: [(0, count - counters[index])]
                          for index, count in enumerate(block.counters) if count != counters[index]}
        status_events = {1 << b: [0] for b in range(5) if marks & 1 << b}
        return counters, status, counter_events, status_events

    def sync_beat(self, write, tuser, tlast, tdata, earlier=None):
        """The beat of a synchronized write, with the clears placed by edge.

        A stray beat's marks are recorded one edge after the beat, and its
        causes from that edge on, one per edge. An output packet released on
        the beat's edge (`earlier`) leaves its marks on that edge. A clear on
        the edge of an event leaves a counter at zero and a status bit set.
        """
        block = self.block
        if self.lines and self.lines[-1].startswith("BEAT") and self.last_causes > 1:
            raise CaseError("synchronized write right after a beat with two causes")
        if earlier:
            counters, status, counter_events, status_events = earlier
        else:
            counters, status, counter_events, status_events = \
                list(block.counters), block.irq_status, {}, {}
        position = len(self.lines)
        event = self.beat(tuser, tlast, tdata)
        if write["plain"] is not None and write["offset"] < 0:
            write["err"] = block.write(write["addr"], write["plain"], write["strb"])

        # events as (edge, amount), with edges counted from the beat's edge
        causes = [word for word in event.split() if word in CAUSE_NAMES]
        for order, name in enumerate(causes):
            cause = CAUSE_NAMES.index(name) + 1
            counter_events.setdefault(cause - 1, []).append((1 + order, 1))
            bit = block_model.IRQ_DROP if cause == block_model.CAUSE_NO_BANK else block_model.IRQ_ABORT
            status_events.setdefault(bit, []).append(1 + order)
        if event.endswith("stray"):
            counter_events.setdefault(STRAY_COUNTER, []).append((1, 1))
            status_events.setdefault(block_model.IRQ_STRAY, []).append(1)
        for index, count in enumerate(block.counters):
            if count - counters[index] != sum(amount for _, amount in counter_events.get(index, [])):
                raise CaseError("synchronized beat moved counter %d in a way the edges do not cover"
                                % index)

        clear_edge = -write["offset"]
        if write["clear"]:
            block.counters = [sum(amount for edge, amount in counter_events.get(index, [])
                                  if edge > clear_edge)
                              for index in range(len(block.counters))]
        if write["w1c"]:
            value = 0
            for bit in (1 << b for b in range(5)):
                edges = status_events.get(bit, [])
                kept = status & bit and not write["w1c"] & bit
                marked = edges and (not write["w1c"] & bit or max(edges) >= clear_edge)
                value |= bit if kept or marked else 0
            block.irq_status = value

        self.lines.insert(position, "APBWSYNC %03x %08x %x %d %d" % (
            write["addr"], write["data"] & 0xFFFFFFFF, write["strb"], write["err"],
            write["offset"]))
        self.check_clear("synchronized write of %03x" % write["addr"], write["addr"],
                         write["data"], write["strb"])
        return event

    def sync_read_beat(self, sync, tuser, tlast, tdata):
        """A beat with a read whose setup phase begins `offset` edges before it.

        The read sees the state before the beat when it looks at the beat's
        edge or earlier, and after it from the edge that records the beat's
        last event (the claim and a first cause one edge after the beat, each
        further cause one edge later).
        """
        beats = [line for line in self.lines if not line.startswith("#")]
        if beats and beats[-1].startswith("BEAT"):
            self.idle(SETTLE_CYCLES)
        addr, offset = number(sync["addr"]), int(sync["offset"])
        mask = self.sync_read_mask(addr, number(sync.get("mask", 0xFFFFFFFF)))
        complete = offset - 2
        if complete > -1:
            margin = self.block.idle_margin()
            if margin is not None and abs(complete + 1 - margin) < IDLE_GUARD:
                raise CaseError("a read %d edges before the beat holds it back too close to "
                                "IDLE_LIMIT" % offset)
            self.block.idle_cycles(complete + 1)
        before, err = self.register_now(addr, mask)
        position = len(self.lines)
        event = self.beat(tuser, tlast, tdata)
        if complete < 0 and self.block.in_packet is not None:
            self._apb_inside_packet()
        after, _ = self.register_now(addr, mask)
        causes = [word for word in event.split() if word in CAUSE_NAMES]
        seen = -offset
        words = event.split()
        claimed = int(words[words.index("claim") + 2]) if "claim" in words else None
        if seen <= 0:
            value = before
        elif (seen == 1 and addr == 0x00C and claimed is not None
              and self.block.banks[claimed] is None):
            # a claim that fails on its own beat shows INGEST for one edge
            value = after | 1 << (3 * claimed)
        elif seen >= max(1, len(causes)) or before & mask == after & mask:
            value = after
        else:
            raise CaseError("synchronized read between two causes of one beat")
        mask = 0 if err else mask
        self.lines.insert(position, "APBRSYNC %03x %08x %08x %d %d" % (
            addr, value & mask, mask, err, offset))
        return event

    def op_idle_abort(self, step):
        """An open packet left to the IDLE_LIMIT abort, with one access tied to its edge.

        The last beat sent is accepted at edge t and the abort is recorded at
        R = t + IDLE_LIMIT + 1. A write completes, or a read begins its setup
        phase, at edge R + `at`. A read sees the abort from `at` = 0 on. A
        CLEAR_COUNTERS from `at` = 0 on leaves every counter at zero, and a
        write of one to ABORT clears the bit only from `at` = 1 on.
        """
        block = self.block
        cfg = block_model.config_from_registers(block.active)
        limit = cfg.idle_limit
        if limit == 0 or block.in_packet is not None or block.discarding:
            raise CaseError("idle_abort needs IDLE_LIMIT and no open packet")
        yi, yq, erase = stim.noise_only(self.rng, cfg)
        beat_list = stim.beats(yi, yq, erase)[:int(step.get("cut", 2))]
        if not beat_list or beat_list[-1][1]:
            raise CaseError("idle_abort must stop before the last beat")
        access = step.get("write") or step.get("read")
        if bool(step.get("write")) == bool(step.get("read")):
            raise CaseError("idle_abort takes one write or one read")
        if step.get("read") and len(beat_list) < 2:
            raise CaseError("idle_abort reads after a second beat, clear of the claim")
        at = int(access["at"])
        offset = -(limit + 1 + at)

        # an access that completes at or before the beat's edge holds the beat back
        complete = offset - 2 if step.get("read") else offset
        gap = complete + 1 if complete > -1 else 0
        if gap >= limit:
            raise CaseError("an access at R %+d holds the last beat back %d cycles, which reaches "
                            "IDLE_LIMIT" % (at, gap))
        self.comment("packet %s left open for IDLE_LIMIT %d, access at R %+d"
                     % (step.get("label", ""), limit, at))
        for beat in beat_list[:-1]:
            event = self.beat(*beat)
            if block.in_packet is None:
                raise CaseError("idle_abort packet ended early: %s" % event)

        position = len(self.lines)
        block.idle_cycles(gap)
        event = self.beat(*beat_list[-1])
        if block.in_packet is None or any(word in CAUSE_NAMES for word in event.split()):
            raise CaseError("idle_abort packet ended early: %s" % event)
        if step.get("read"):
            addr = number(access["addr"])
            mask = self.sync_read_mask(addr, number(access.get("mask", 0xFFFFFFFF)),
                                       SYNC_SLACK + limit + len(beat_list))
            value, err = self.register_now(addr, mask) if at < 0 else (None, 0)
            block.idle_cycles(limit)
            if at >= 0:
                value, err = self.register_now(addr, mask)
            mask = 0 if err else mask
            line = "APBRSYNC %03x %08x %08x %d %d" % (addr, value & mask, mask, err, offset)
        else:
            addr, data = number(access["addr"]), number(access["data"])
            strb = number(access.get("strb", 15))
            if addr not in (CTRL, IRQ_STATUS) or addr == CTRL and data & ~CLEAR_COUNTERS:
                raise CaseError("idle_abort writes only CLEAR_COUNTERS or IRQ_STATUS")
            clear_first = at < 0 if addr == CTRL else at <= 0
            if clear_first:
                err = block.write(addr, data, strb)
                block.idle_cycles(limit)
            else:
                block.idle_cycles(limit)
                err = block.write(addr, data, strb)
            line = "APBWSYNC %03x %08x %x %d %d" % (addr, data & 0xFFFFFFFF, strb, err, offset)
        if block.in_packet is not None:
            raise CaseError("idle_abort: the model kept the packet")
        self.lines.insert(position, line)
        if step.get("write"):
            self.check_clear("idle_abort write of %03x" % addr, addr, data, strb)
        self.emit("IDLE %d" % (limit + 4))

    def op_drain_release(self, step):
        """The TLAST handshake of the oldest packet meets a read of STATUS.

        The sink starts with the oldest packet's TLAST beat held, so its bank
        waits in DRAIN until the bank behind it is READY. The beat is
        released on the edge h of a stray beat, and the read begins its setup
        phase `offset` edges before h. The old bank reads FREE from h on, and the bank behind it
        reads READY at h and DRAIN from h + 1 on.
        """
        block = self.block
        offset = int(step["offset"])
        if self.sink != 0 or len(self.pending) != 2 or block.in_packet is not None:
            raise CaseError("drain_release needs two packets waiting and a stopped sink")
        if self.bank_doubt:
            raise CaseError("drain_release while the bank numbers depend on when a packet left")
        if not -4 <= offset <= 8:
            raise CaseError("drain_release reads from 8 edges before to 4 after the handshake")
        old, new = block.outbox[0].bank, block.outbox[1].bank
        held = 5 << (3 * old) | 4 << (3 * new)

        # the sink starts with the hold already set, so the TLAST beat cannot leave early
        self.sink = 100
        self.emit("SINK 100")
        self.emit("SYNCLAST %d" % step.get("max_cycles", 200000))
        self.emit("POLL 00c %08x 0000003f %d" % (held, step.get("max_cycles", 200000)))
        seen = -offset
        value = held if seen < 0 else 4 << (3 * new) if seen == 0 else 5 << (3 * new)
        self.emit("APBRSYNC 00c %08x 0000003f 0 %d" % (value, offset))
        tdata = int(self.rng.integers(0, 1 << 62)) << 64 | int(self.rng.integers(0, 1 << 62))
        tuser = int(self.rng.integers(0, 1 << 17)) << 1
        event = self.beat(tuser, 0, tdata)
        if event != "stray":
            raise CaseError("drain_release beat gave '%s'" % event)
        self.received += 1
        block.drain(1)
        del self.pending[:1]

    def op_status_trace(self, step):
        """Reads the bank of the packet just sent until it reads DRAIN, `phase` edges late."""
        block = self.block
        bank = int(step["bank"])
        if not self.lines or not self.lines[-1].startswith("BEAT"):
            raise CaseError("status_trace must follow the last beat of a packet")
        if len(self.pending) != 1 or block.outbox[-1].bank != bank:
            raise CaseError("status_trace needs the packet of bank %d alone in the block" % bank)
        if self.bank_doubt:
            raise CaseError("status_trace while the bank numbers depend on when a packet left")
        phase = int(step.get("phase", 0))
        if phase:
            self.idle(phase, exact=True)
        self.emit("TRACE %d %d" % (bank, step.get("max_cycles", 100000)))

    def op_sweep(self, step):
        """Runs `steps` once per value, with every string "$name" in them replaced by it."""
        marker = "$" + step["name"]

        def put(item, value):
            if isinstance(item, dict):
                return {key: put(entry, value) for key, entry in item.items()}
            if isinstance(item, list):
                return [put(entry, value) for entry in item]
            return value if item == marker else item

        for value in step["values"]:
            self.run(put(step["steps"], value))

    def op_status_trace_check(self, step):
        self.emit("TRACECHECK")

    def idle(self, cycles, exact=False):
        margin = self.block.idle_margin()
        if margin is not None and not exact and abs(cycles - margin) < IDLE_GUARD:
            raise CaseError("idle gap of %d cycles too close to IDLE_LIMIT" % cycles)
        self.block.idle_cycles(cycles)
        self.emit("IDLE %d" % cycles)

    def collect(self):
        """Moves newly finished packets into the expected list."""
        while len(self.pending) < len(self.block.outbox):
            packet = self.block.outbox[len(self.pending)]
            cfg = packet.cfg
            low_conf = any(link["flags"] for link in packet.result["links"][:cfg.nrx * cfg.nss])
            self.last_packet = packet
            entry = dict(required=True, beats=packet.beats, seq=packet.seq,
                         marks=detector_marks(packet, self.block.excision_en),
                         start=len(self.lines), sink=self.sink, bank=packet.bank,
                         low_conf=low_conf)
            self.expected.append(entry)
            self.pending.append(entry)

    def wait_out(self, leave=0, max_cycles=None):
        count = len(self.pending) - leave
        if count <= 0:
            return
        if self.sink == 0:
            raise CaseError("WAITOUT with the sink stopped")
        packets = self.block.outbox[:count]
        if max_cycles is None:
            max_cycles = 20000
            for packet in packets:
                cfg = packet.cfg
                work = cfg.nrx * cfg.nss * cfg.niter * 2 * (cfg.size // 8 + 80)
                max_cycles += work + len(packet.beats) * 100 * 4 // self.sink
        self.received += count
        self.block.drain(count)
        del self.pending[:count]
        self.emit("WAITOUT %d %d" % (self.received, max_cycles))

    # Steps

    def run(self, steps):
        for step in steps:
            op = step["op"]
            handler = getattr(self, "op_" + op, None)
            if handler is None:
                raise CaseError("unknown op %s" % op)
            handler(step)
            self.collect()

    def op_reset(self, step):
        self.check_reset(step)
        self.resets += 1
        for entry in self.pending:
            entry["required"] = False
            entry["reset"] = self.resets
        self.pending = []
        if self.held_reset is not None:
            raise CaseError("a reset before the beat held through the reset before it")
        write = step.get("write")
        source = step.get("source")
        if source is not None:
            self.reset_with_beat(step, source, write)
            return
        if step.get("read"):
            if write:
                raise CaseError("a reset takes a write or a read, not both")
            self.reset_with_read(step)
            return
        if not write:
            self.block.reset()
            self.emit("RESET %d" % step.get("cycles", 4))
            return

        # A write whose setup phase meets the reset completes after it and
        # acts. One whose access phase ends on the first reset edge is lost.
        addr, data = number(write["addr"]), number(write["data"])
        strb, phase = number(write.get("strb", 15)), write["phase"]
        if phase == "setup":
            self.block.reset()
            err = self.block.write(addr, data, strb)
        else:
            err = self.block.write(addr, data, strb)
            self.block.reset()
        self.emit("APBWRESET %03x %08x %x %d %s %d" % (addr, data & 0xFFFFFFFF, strb, err, phase,
                                                      step.get("cycles", 4)))

    def reset_with_read(self, step):
        """A read whose setup or access phase meets the reset.

        One whose access phase ends on the first reset edge returns what it
        took in its setup phase. One in its setup phase at that edge waits
        and reads the reset values.
        """
        read = step["read"]
        addr, phase = number(read["addr"]) & 0xFFC, read["phase"]
        if addr == 0x00C:
            raise CaseError("STATUS read through a reset")
        if phase not in ("setup", "access"):
            raise CaseError("read phase must be setup or access, not %s" % phase)
        self.settle()
        if phase == "setup":
            self.block.reset()
            data, err = self.block.read(addr)
        else:
            data, err = self.block.read(addr)
            self.block.reset()
        mask = 0 if err else number(read.get("mask", 0xFFFFFFFF))
        self.emit("APBRRESET %03x %08x %08x %d %s %d" % (addr, data & mask, mask, err, phase,
                                                        step.get("cycles", 4)))

    def reset_with_beat(self, step, source, write):
        """A reset that the tone source meets with a beat on the bus.

        With `held` the next beat goes valid after the first reset edge and
        is held until it is taken. With `streaming` the next beat completes
        on the first reset edge, where it is lost, and the one after it is
        held. A one-cycle reset leaves nothing to hold a beat through unless
        a lost beat comes first.
        """
        lost = {"held": 0, "streaming": 1}.get(source)
        cycles = int(step.get("cycles", 4))
        if lost is None:
            raise CaseError("reset source must be held or streaming, not %s" % source)
        if write or step.get("read"):
            raise CaseError("a reset takes an APB access or a beat on the bus, not both")
        if cycles < 2 - lost:
            raise CaseError("a held beat needs a reset of two cycles or more")
        self.block.reset()
        self.held_reset = dict(lost=lost, sent=0, position=len(self.lines))
        self.emit("RESETHOLD %d %d" % (cycles, lost))

    def op_write(self, step):
        self.apb_write(number(step["addr"]), number(step["data"]), number(step.get("strb", 15)),
                       step.get("err"))

    def op_read(self, step):
        self.apb_read(number(step["addr"]), number(step.get("mask", 0xFFFFFFFF)))

    def op_read_all(self, step):
        for addr in sorted(set(REGISTER_NAMES.values()) - {0x00C}):
            self.apb_read(addr)
        for addr in range(0x100, 0x140, 4):
            self.apb_read(addr)
        for addr in range(0x200, 0x280, 4):
            self.apb_read(addr)
        if self.block.status_known() is not None:
            self.apb_read(0x00C)

    def op_write_range(self, step):
        """Writes every value from `first` to `last` to one register, each read back."""
        addr = number(step["addr"])
        for value in range(number(step["first"]), number(step["last"]) + 1):
            self.apb_write(addr, value, 0xF, step.get("err"))
            self.apb_read(addr)

    def op_apply(self, step):
        self.apb_write(0x008, 1)

    def op_clear_counters(self, step):
        self.apb_write(0x008, 2)

    def op_idle(self, step):
        self.idle(step["cycles"])

    def op_sink(self, step):
        stopped = self.sink > 0 and step["percent"] == 0
        self.sink = step["percent"]
        self.emit("SINK %d" % self.sink)
        gone = self.may_have_left() if stopped else []
        if gone:
            raise CaseError("sink step to 0 percent: the packet with sequence number %d may "
                            "already have left the output, so the model cannot tell which banks "
                            "stay held" % gone[0]["seq"])

    def op_waitout(self, step):
        self.wait_out(step.get("leave", 0), step.get("max_cycles"))

    def op_irq(self, step):
        self.settle()
        if self.pending and self.sink > 0 and self.block.irq_enable & 9:
            raise CaseError("IRQ check while DONE may still change")
        self.emit("IRQ %d" % self.block.irq())

    def op_poll_busy(self, step):
        value = 0
        for bank in step["banks"]:
            value |= 4 << (3 * bank)
        self.emit("POLL 00c %08x %08x %d" % (value, value, step.get("max_cycles", 100000)))

    def op_poll(self, step):
        self.settle()
        self.emit("POLL %03x %08x %08x %d" % (number(step.get("addr", "STATUS")),
                                             number(step["value"]), number(step["mask"]),
                                             step.get("max_cycles", 100000)))

    def op_poll_free(self, step):
        if self.block.status_known() is None:
            raise CaseError("poll for free banks while the model holds a bank")
        self.emit("POLL 00c 00000000 0000003f %d" % step.get("max_cycles", 200000))

    def op_comment(self, step):
        self.comment(step["text"])

    def op_gap_claims(self, step):
        """Single-beat packets that claim a bank and abort with TONE_GAP on TLAST."""
        for _ in range(step["count"]):
            event = self.beat(1 | 2 << 1, 1, 0)
            if not event.endswith("TONE_GAP"):
                raise CaseError("gap claim gave '%s'" % event)

    def op_stray(self, step):
        sync = step.get("write_with")
        for index in range(step.get("count", 1)):
            tdata = int(self.rng.integers(0, 1 << 62)) << 64 | int(self.rng.integers(0, 1 << 62))
            tuser = int(self.rng.integers(0, 1 << 17)) << 1
            if index > 0 or not sync:
                self.beat(tuser, int(step.get("tlast", 0)), tdata)
                continue

            self.sync_beat(self.sync_prepare(sync), tuser, int(step.get("tlast", 0)), tdata)

    def op_config(self, step):
        writes = self.config_writes(step)
        part = step.get("slice")
        if part:
            writes = writes[part[0]:part[1]]
        for addr, data in writes:
            self.apb_write(addr, data)
        if step.get("apply", True):
            self.apb_write(0x008, 1)

    def config_writes(self, step):
        shadow = self.block.shadow
        cfg0, cfg1, cfg2 = shadow[0x010], shadow[0x014], shadow[0x018]
        fields0 = dict(n_log=(0, 3, 0), cp_eighth=(2, 1, 0), nrx=(4, 3, 1), nss=(8, 3, 1),
                       nsym=(12, 3, 1), niter=(16, 3, 1))
        for name, (pos, mask, bias) in fields0.items():
            if name in step:
                value = int(step[name]) - bias
                cfg0 = (cfg0 & ~(mask << pos)) | ((value & mask) << pos)
        fields1 = dict(precursor=(0, 0xFF), lmin=(8, 0xFF), out_scale=(16, 0x3F))
        for name, (pos, mask) in fields1.items():
            if name in step:
                cfg1 = (cfg1 & ~(mask << pos)) | ((int(step[name]) & mask) << pos)
        fields2 = dict(beta=(0, 0xFFFF), long_ratio=(16, 0xFF))
        for name, (pos, mask) in fields2.items():
            if name in step:
                cfg2 = (cfg2 & ~(mask << pos)) | ((int(step[name]) & mask) << pos)
        writes = [(0x010, cfg0), (0x014, cfg1), (0x018, cfg2)]

        # CFG3 only when the step sets GAMMA
        if "gamma" in step:
            writes.append((0x028, int(step["gamma"]) & 0xFF))
        if "sigma2_floor" in step:
            mant, exp = step["sigma2_floor"]
            writes.append((0x01C, mant | (exp & 0xFF) << 16))
        if "idle_limit" in step:
            writes.append((0x020, int(step["idle_limit"])))
        if "cover" in step:
            writes.append((0x024, number(step["cover"])))

        n_log = cfg0 & 3
        tones = step.get("tone_map")
        if tones is not None:
            if tones == "standard":
                words = stim.map_words(stim.standard_used(n_log))
            elif tones == "random":
                words = stim.map_words(stim.random_used(self.rng, n_log, step.get("density", 0.8)))
            elif tones == "none":
                words = [0] * 16
            elif isinstance(tones, dict):
                words = stim.map_words(band_used(n_log, *tones["band"]))
            else:
                words = [number(w) for w in tones]
            writes += [(0x100 + 4 * w, words[w]) for w in range(16)]
        training = step.get("training")
        if training is not None:
            if training == "random":
                words = stim.random_training(self.rng)
            else:
                words = [number(w) for w in training]
            writes += [(0x200 + 4 * w, words[w]) for w in range(32)]
        return writes

    # Packets

    def packet_samples(self, step, cfg):
        kind = step.get("kind", "channel")
        if kind == "railed":
            return stim.railed(self.rng, cfg)
        if kind == "noise":
            return stim.noise_only(self.rng, cfg, step.get("rms", 64.0))
        if kind == "tones":
            return tone_samples(step, cfg)
        if kind == "drawn":
            return step["samples"]
        chan = step.get("channel", {})
        response = stim.channel_taps(self.rng, cfg.nrx, cfg.nss, chan.get("taps", 5), cfg.size,
                                     chan.get("offset", 0), chan.get("extra"), chan.get("equal", False),
                                     chan.get("delays"), chan.get("powers"),
                                     chan.get("mean_power", False))
        erase = np.zeros((cfg.nsym, 4, cfg.size), dtype=bool)
        for spec in step.get("erase", []):
            symbols = spec.get("symbols", list(range(cfg.nsym)))
            if "fraction" in spec:
                tones = np.flatnonzero(self.rng.random(cfg.size) < spec["fraction"])
            else:
                tones = spec.get("tones", list(range(cfg.size)))
            tones = [k for k in tones if k not in spec.get("except", [])]
            for n in symbols:
                erase[n, spec["antenna"], tones] = True
        interferers = [(spec["tones"], spec.get("level_db", 20.0), spec.get("signs"),
                        spec.get("antennas")) for spec in step.get("interferers", [])]
        yi, yq, erase, _ = stim.receive(self.rng, cfg, response, step.get("snr_db", 25.0),
                                        step.get("backoff", 8.0), interferers, erase,
                                        faded=step.get("faded", False))
        low, high = step.get("rail_values", [stim.RAIL_LOW, stim.RAIL_HIGH])
        for antenna in step.get("rail_antennas", []):
            stim.rail_antenna(self.rng, yi, yq, antenna, low, high)
        return yi, yq, erase

    def op_packet(self, step):
        block = self.block
        self.last_packet = None
        self.last_label = step.get("label", "")

        # the start of packet meets the TLAST handshake of the oldest packet out
        earlier = None
        if step.get("at_release"):
            if not self.pending or self.sink != 100:
                raise CaseError("at_release needs a packet to leave and a sink that is always ready")
            # With one packet pending, an early departure leaves SYNCLAST no
            # TLAST beat to hold, and the testbench fails the case on it.
            if self.may_have_left() and len(self.pending) > 1:
                raise CaseError("packet %s with at_release: the packet with sequence number %d may "
                                "already have left the output, so SYNCLAST would hold a later "
                                "TLAST beat" % (step.get("label", ""), self.pending[0]["seq"]))
            self.emit("SYNCLAST %d" % step.get("max_cycles", 200000))
            self.received += 1
            if step.get("write_with_sop"):
                earlier = self.release_events()
            else:
                block.drain(1)
            del self.pending[:1]

        # an APB read whose setup phase begins `offset` edges before the start of packet
        read_sync = step.get("read_with_sop")
        if read_sync and (step.get("write_with_sop") or earlier):
            raise CaseError("read_with_sop goes with neither write_with_sop nor at_release")

        # an APB write that completes `offset` edges before the start of packet
        sync = step.get("write_with_sop")
        write = None
        if sync:
            write = self.sync_prepare(sync)
            if block.in_packet is not None:
                self._apb_inside_packet()

        cfg = block_model.config_from_registers(block.active)
        if step.get("size_from_shadow"):
            cfg = block_model.config_from_registers(block.shadow)

        # a packet that needs a bank waits for one while the sink runs
        busy = all(b is not None for b in block.banks)
        if busy and self.sink > 0 and step.get("wait_for_bank", True) and block.in_packet is None:
            self.wait_out(leave=len(self.pending) - 1)
        elif busy and self.sink > 0 and block.in_packet is None:
            raise CaseError("start of packet with no free bank and a running sink")

        yi, yq, erase = self.packet_samples(step, cfg)
        weak = step.get("weak")
        if weak:
            for antenna in weak["antennas"]:
                stim.weak_antenna(self.rng, yi, yq, antenna, weak.get("rms", 0.25))
        beat_list = stim.beats(yi, yq, erase)
        abort = step.get("abort")
        if abort:
            where = abort.get("at", "first")
            position = {"first": 0, "middle": len(beat_list) // 2, "last": len(beat_list) - 1,
                        "before_last": len(beat_list) - 2}.get(where, where)
            beat_list, position = stim.tamper(beat_list, abort["cause"], int(position),
                                              int(abort.get("step", 2)))
            tail = abort.get("tail", "rest")
            if tail == "none":
                beat_list = beat_list[:position + 1]
            elif isinstance(tail, int):
                beat_list = beat_list[:position + 1 + tail]
        if "cut" in step:
            beat_list = beat_list[:step["cut"]]
        beat_reads = self.beat_accesses(step, "read_with_beat", beat_list,
                                        position if abort else None)
        beat_writes = self.beat_accesses(step, "write_with_beat", beat_list,
                                         position if abort else None)
        if set(beat_reads) & set(beat_writes):
            raise CaseError("read_with_beat and write_with_beat on one beat")
        if 0 in set(beat_reads) | set(beat_writes) and (read_sync or write or step.get("at_release")):
            raise CaseError("an access tied to the first beat goes with neither read_with_sop, "
                            "write_with_sop nor at_release")

        gaps = {gap["after"]: (gap["cycles"], gap.get("exact", False))
                for gap in step.get("gaps", [])}
        during = {item["after"]: item["steps"] for item in step.get("during", [])}
        latency = step.get("latency")
        label = step.get("label", "")
        self.comment("packet %s%s" % (label, "" if not abort else " abort " + abort["cause"]))
        for index, beat in enumerate(beat_list):
            if latency and index == len(beat_list) - 1:
                self.emit("LATSTART")
            if index == 0 and read_sync:
                self.sync_read_beat(read_sync, *beat)
            elif index == 0 and write:
                self.sync_beat(write, *beat, earlier=earlier)
                if write["offset"] < 0 and block.in_packet is not None:
                    self._apb_inside_packet()
            elif index in beat_reads:
                self.sync_read_beat(beat_reads[index], *beat)
            elif index in beat_writes:
                if block.in_packet is not None:
                    self._apb_inside_packet()
                self.sync_beat(self.sync_prepare(beat_writes[index]), *beat)
                if beat_writes[index]["offset"] < 0 and block.in_packet is not None:
                    self._apb_inside_packet()
            else:
                self.beat(*beat)
            self.collect()
            if index in gaps:
                self.idle(*gaps[index])
            if index in during:
                self.run(during[index])
        if latency:
            self.emit("LATCHECK %d %s" % (latency["limit"], latency["label"]))
            if self.pending and self.pending[-1]["start"] == len(self.lines) - 1:
                self.pending[-1]["latcheck"] = len(self.lines) - 1
        if step.get("excise_every_pass") or "excise_last_pass" in step:
            self.check_excisions(label or (latency or {}).get("label", ""),
                                 step.get("excise_last_pass"))
        if "expect_flagged" in step or "expect_no_tones" in step or "expect_raised" in step:
            self.check_detector(label or (latency or {}).get("label", ""), step)

    def beat_accesses(self, step, key, beat_list, abort_position):
        """The accesses of `read_with_beat` or `write_with_beat` by beat index.

        Each access names its beat by number, by `first`, `middle`, `last` or
        `before_last` as `abort` does, or by `abort` for the aborting beat.
        """
        accesses = step.get(key, [])
        if isinstance(accesses, dict):
            accesses = [accesses]
        named = {"first": 0, "middle": len(beat_list) // 2, "last": len(beat_list) - 1,
                 "before_last": len(beat_list) - 2, "abort": abort_position}
        placed = {}
        for access in accesses:
            index = named.get(access["beat"], access["beat"])
            if index is None or not 0 <= int(index) < len(beat_list) or int(index) in placed:
                raise CaseError("%s at beat %s of a packet of %d beats"
                                % (key, access["beat"], len(beat_list)))
            placed[int(index)] = access
        return placed

    def check_excisions(self, label, last_pass=None):
        """Fails the case unless the last packet excised as the step says.

        Every link must excise in every pass but the last. In the last pass
        every link must excise too, or with `last_pass` (one 0 or 1 per link,
        link 0 first) exactly the links marked 1.
        """
        if not self.block.outbox or self.block.outbox[-1].result is None:
            raise CaseError("packet %s: no estimate to check for excisions" % label)
        packet = self.block.outbox[-1]
        cfg = packet.cfg
        links = cfg.nrx * cfg.nss
        counts = []
        for link in packet.result["links"][:links]:
            counts.append([step["removed"] for step in link["trace"] if step["iteration"] > 1])
        wanted = [True] * links if last_pass is None else [bit == "1" for bit in last_pass]
        good = cfg.niter > 1 and len(wanted) == links
        for row, excises in zip(counts, wanted):
            good = good and len(row) == cfg.niter - 1 and 0 not in row[:-1]
            good = good and bool(row and row[-1]) == excises
        if not good:
            raise CaseError("packet %s: the excisions per link and pass are %s" % (label, counts))
        self.comment("packet %s excises per link and pass: %s" % (label, counts))

    def check_detector(self, label, step):
        """Fails the case unless the last packet's flags and empty links are as the step says.

        `expect_flagged` lists the flagged tones of antennas 0 to 3 before
        the header's saturation, `expect_raised` the tones that each antenna
        raises by its own test, and `expect_no_tones` (one 0 or 1 per link,
        link 0 first) the links that end with NO_TONES.
        """
        if not self.block.outbox or self.block.outbox[-1].result is None:
            raise CaseError("packet %s: no estimate to check for flags" % label)
        packet = self.block.outbox[-1]
        result = packet.result
        links = packet.cfg.nrx * packet.cfg.nss
        no_tones = "".join("1" if link["flags"] & fixed.FLAG_NO_TONES else "0"
                           for link in result["links"][:links])
        wanted = step.get("expect_flagged")
        if wanted is not None and list(wanted) != list(result["flagged"]):
            raise CaseError("packet %s: the model flags %s tones per antenna" % (label, result["flagged"]))
        raised = raised_counts(packet, self.block.excision_en)
        if "expect_raised" in step and list(step["expect_raised"]) != raised:
            raise CaseError("packet %s: the antennas raise %s tones by their own test" % (label, raised))
        if "expect_no_tones" in step and step["expect_no_tones"] != no_tones:
            raise CaseError("packet %s: the links with NO_TONES are %s" % (label, no_tones))
        self.comment("packet %s flags per antenna %s, raised per antenna %s, NO_TONES per link %s, "
                     "marks %s" % (label, result["flagged"], raised, no_tones,
                                   " ".join(detector_marks(packet, self.block.excision_en))))

    def op_expect_links(self, step):
        """Fails the case unless every link of the last packet step's estimate is as the step says.

        A case with `known_issue` records a miss in `misses` and in the script
        instead, and goes on, so that its packets still reach the testbench.

        `flags` names the one flag that every link carries (LONG, EXCESS,
        NOISE_ONLY or NO_TONES), or `none`. With `LONG_OR_EXCESS` every link
        carries LONG, EXCESS or both, and no other flag. `flags_not` names a
        flag, or a list of them, that no link carries. `taps` is the L of
        every link (a number, `cp` or `lmin`) and `taps_max` its upper bound.
        """
        packet = self.last_packet
        if packet is None or packet.result is None:
            raise CaseError("expect_links: the last packet step left no estimate")
        cfg = packet.cfg
        links = packet.result["links"][:cfg.nrx * cfg.nss]
        label = "%d (%s)" % (packet.seq, self.last_label)
        names = {name: {bit} for name, bit in LINK_FLAGS.items()}
        names.update(none={0}, LONG_OR_EXCESS={fixed.FLAG_LONG, fixed.FLAG_EXCESS,
                                               fixed.FLAG_LONG | fixed.FLAG_EXCESS})
        if step.get("flags", "none") not in names:
            raise CaseError("expect_links: no flag named %s" % step["flags"])
        wanted_flags = names[step["flags"]] if "flags" in step else None
        barred = step.get("flags_not", [])
        if isinstance(barred, str):
            barred = [barred]
        if not all(name in LINK_FLAGS for name in barred):
            raise CaseError("expect_links: flags_not takes %s, not %s" % (", ".join(LINK_FLAGS), barred))
        barred_bits = sum(LINK_FLAGS[name] for name in set(barred))
        wanted_taps = step.get("taps")
        if wanted_taps == "cp":
            wanted_taps = cfg.cp
        elif wanted_taps == "lmin":
            wanted_taps = cfg.lmin
        most = step.get("taps_max")

        misses = []
        for index, link in enumerate(links):
            good = wanted_flags is None or link["flags"] in wanted_flags
            good = good and not link["flags"] & barred_bits
            good = good and (wanted_taps is None or link["taps"] == wanted_taps)
            good = good and (most is None or link["taps"] <= most)
            if not good:
                misses.append("link %d L %d flags %s" % (index, link["taps"],
                                                         flag_names(link["flags"])))
        if misses:
            text = "packet %s: %d of %d links miss expect_links: %s" % (
                label, len(misses), len(links), ", ".join(misses))
            if not self.case.get("known_issue"):
                raise CaseError(text)
            self.misses.append(text)
            self.comment("known issue, " + text)
            return
        self.comment("packet %s L per link %s, flags %s" % (
            label, [link["taps"] for link in links],
            " ".join(flag_names(link["flags"]) for link in links)))

    def op_random_packets(self, step):
        """Back-to-back packets with random configurations and tone maps."""
        for index in range(step["count"]):
            n_log = int(self.rng.choice(step.get("n_log", [0, 1])))
            nsym = int(self.rng.integers(1, 5))
            nss = int(self.rng.integers(1, nsym + 1))
            cover = 0x6CA0 if nsym != 3 else self._cover3(nss)
            cfg = dict(op="config", n_log=n_log, cp_eighth=int(self.rng.integers(0, 2)),
                       nrx=int(self.rng.integers(1, 5)), nss=nss, nsym=nsym,
                       niter=int(self.rng.integers(1, 5)), cover=cover,
                       tone_map="random", density=float(self.rng.uniform(0.3, 1.0)),
                       training="random", lmin=int(self.rng.integers(1, 5)),
                       precursor=int(self.rng.integers(0, 4)),
                       out_scale=int(self.rng.integers(-1, 3)))
            if step.get("jammed"):
                cfg["gamma"] = int(self.rng.choice([0, 1, 3, 12, 12, 12, 40, 255]))
                cfg["beta"] = int(self.rng.choice([0, 0x600, 0x600, 0x1800]))
            self.op_config(cfg)
            packet = dict(op="packet", channel=dict(taps=int(self.rng.choice([5, 8, 12]))),
                          snr_db=float(self.rng.uniform(5, 30)), label="random %d" % index)
            if step.get("jammed"):
                self._jam(packet, 64 << n_log, nsym)
            self.op_packet(packet)
            self.collect()

    def op_random_tones(self, step):
        """Back-to-back packets of drawn samples, each with GAMMA on one tone's flag decision."""
        for index in range(step["count"]):
            n_log = int(self.rng.choice(step.get("n_log", [0, 1, 2, 3])))
            size = 64 << n_log
            nsym = int(self.rng.integers(1, 5))
            nss = int(self.rng.integers(1, nsym + 1))
            nrx = int(self.rng.integers(1, 5))
            used = self._drawn_map(size)
            yi, yq, erase = self._drawn_samples(size, nsym)

            # GAMMA at the largest value that raises a tone, or one above it
            gamma, decided = self._decision_gamma(yi[:, :nrx], yq[:, :nrx], erase[:, :nrx], used, nsym)
            words = stim.map_words(used)
            if self.rng.random() < 0.3:
                # map bits at or above N, which the block must ignore
                for word in range(size // 32, 16):
                    words[word] = int(self.rng.integers(0, 1 << 32))
            cfg = dict(op="config", n_log=n_log, cp_eighth=int(self.rng.integers(0, 2)), nrx=nrx,
                       nss=nss, nsym=nsym, niter=int(self.rng.integers(1, 3)),
                       cover=0x6CA0 if nsym != 3 else self._cover3(nss), tone_map=words,
                       training="random", gamma=gamma)
            self.op_config(cfg)
            speed = int(self.rng.choice(step.get("sink", [100])))
            if speed != self.sink:
                self.op_sink(dict(op="sink", percent=speed))
            label = "drawn %d, GAMMA %d%s" % (index, gamma, decided)
            self.op_packet(dict(op="packet", kind="drawn", samples=(yi, yq, erase), label=label))
            self.collect()

    def _drawn_map(self, size):
        """The standard map, a random map, or every tone with short gaps."""
        pick = self.rng.random()
        if pick < 0.3:
            return stim.standard_used(size.bit_length() - 7)
        if pick < 0.6:
            return self.rng.random(size) < self.rng.uniform(0.3, 1.0)
        used = np.ones(size, dtype=bool)
        for _ in range(int(self.rng.integers(1, 6))):
            start = int(self.rng.integers(0, size))
            used[[(start + k) % size for k in range(int(self.rng.integers(1, 9)))]] = False
        return used

    def _drawn_samples(self, size, nsym):
        """Uniform samples per antenna, strong tones on some antennas and symbols, and erasures."""
        shape = (nsym, 4, size)
        spread = self.rng.integers(20, 400, 4)
        yi = np.zeros(shape, dtype=np.int64)
        yq = np.zeros(shape, dtype=np.int64)
        for antenna in range(4):
            yi[:, antenna] = self.rng.integers(-spread[antenna], spread[antenna] + 1, (nsym, size))
            yq[:, antenna] = self.rng.integers(-spread[antenna], spread[antenna] + 1, (nsym, size))
        for _ in range(int(self.rng.integers(0, 7))):
            tone = int(self.rng.integers(0, size))
            antennas = [a for a in range(4) if self.rng.random() < 0.5] or [int(self.rng.integers(0, 4))]
            symbols = [n for n in range(nsym) if self.rng.random() < 0.8] or [0]
            gain = float(np.exp(self.rng.uniform(np.log(1.5), np.log(40.0))))
            railed = self.rng.random() < 0.15
            for n in symbols:
                for antenna in antennas:
                    level = min(2047.0, spread[antenna] * gain)
                    phase = self.rng.uniform(0, 2 * np.pi)
                    yi[n, antenna, tone] = int(round(level * np.cos(phase)))
                    yq[n, antenna, tone] = int(round(level * np.sin(phase)))
                    if railed:
                        yi[n, antenna, tone] = yq[n, antenna, tone] = stim.RAIL_LOW
        erase = self.rng.random(shape) < self.rng.choice([0.0, 0.01, 0.05])
        for _ in range(int(self.rng.integers(0, 3))):
            erase[:, int(self.rng.integers(0, 4)), int(self.rng.integers(0, size))] = True
        return yi, yq, erase

    def _decision_gamma(self, yi, yq, erase, used, nsym):
        """A GAMMA from 1 to 255 at which one tone's flag turns, with the tone it turns.

        Tone k of antenna r is raised for every GAMMA up to its limit, the
        smaller of ceil(Ptone Nkept / Pkept) - 1 and ceil(Ptone Nnear / Pnear) - 1.
        """
        _, figures = fixed.detect(yi, yq, erase, used, nsym, 1)
        power = fixed.tone_power(yi, yq, nsym)
        known = used[None, :] & ~np.asarray(erase, dtype=bool)[:nsym].any(axis=0)
        limits = []
        for antenna, figure in enumerate(figures):
            if figure["kept_sum"] == 0:
                continue
            for tone in np.flatnonzero(known[antenna] & (figure["near_count"] > 0)):
                tone_power = int(power[antenna, tone])
                limit = -(-tone_power * figure["kept_count"] // figure["kept_sum"]) - 1
                if figure["near_sum"][tone] > 0:
                    near = int(figure["near_sum"][tone])
                    limit = min(limit, -(-tone_power * int(figure["near_count"][tone]) // near) - 1)
                if 1 <= limit <= 254:
                    limits.append((limit, antenna, int(tone)))
        if not limits:
            return int(self.rng.choice([1, 2, 12, 255])), ""
        # every limit equally likely, so the rare high ones get drawn
        values = sorted({entry[0] for entry in limits})
        wanted = values[int(self.rng.integers(0, len(values)))]
        limit, antenna, tone = [entry for entry in limits if entry[0] == wanted][0]
        gamma = limit + int(self.rng.integers(0, 2))
        return gamma, ", tone %d of antenna %d raised up to %d" % (tone, antenna, limit)

    def op_random_mix(self, step):
        """Packets, aborts, truncations, stray beats, idle gaps and applies, drawn at random.

        Each event follows the one before it with no gap, so a start of
        packet meets the tail of the packet before it, its abort, the
        pipeline of its last words or another bank's output. A packet left
        open is truncated by the next start of packet or aborted by
        `IDLE_LIMIT`, and a format with a precursor beyond the prefix aborts
        the packets that start under it with STREAMS. The sink changes speed
        between events, and while it is stopped a packet that finds both
        banks held is dropped.
        """
        idle_limits = step.get("idle_limits", [0, 40])
        kinds = ["clean", "clean", "clean", "abort", "abort", "cut", "stray", "gap_claim",
                 "config", "idle", "sink", "stall"]
        causes = ["TONE_GAP", "TONE_DUP", "EARLY_LAST", "MISSING_LAST"]
        self.op_config(self._random_format(step, int(self.rng.choice(idle_limits))))
        for index in range(step["count"]):
            kind = str(self.rng.choice(kinds))
            block = self.block
            open_packet = block.in_packet is not None
            margin = block.idle_margin()
            label = "mix %d" % index
            if kind == "config":
                if open_packet and margin is not None:
                    continue
                self.op_config(self._random_format(step, int(self.rng.choice(idle_limits))))
            elif kind == "sink":
                self.op_sink(dict(percent=int(self.rng.choice([100, 100, 70, 35]))))
            elif kind == "stall":
                # a stopped sink holds every bank it gets, so the next packets are dropped
                if self.sink == 0 or open_packet:
                    continue
                self.wait_out()
                self.op_sink(dict(percent=0))
            elif kind == "stray":
                self.op_stray(dict(count=int(self.rng.integers(1, 4)),
                                   tlast=int(self.rng.integers(0, 2))))
            elif kind == "gap_claim":
                conflict = block_model.config_from_registers(block.active).conflict()
                if conflict or all(b is not None for b in block.banks) and not open_packet:
                    continue
                self.op_gap_claims(dict(count=1))
            elif kind == "idle":
                cycles = int(self.rng.integers(1, 80))
                if margin is not None and abs(cycles - margin) < IDLE_GUARD:
                    cycles = margin + IDLE_GUARD
                self.idle(cycles)
            else:
                packet = dict(op="packet", label=label,
                              channel=dict(taps=int(self.rng.choice([5, 8, 12]))),
                              snr_db=float(self.rng.uniform(10, 30)))
                cfg = block_model.config_from_registers(block.active)
                beats_total = cfg.nsym * cfg.size // 2
                if kind == "abort":
                    cause = str(self.rng.choice(causes))
                    low = 1 if cause == "TONE_DUP" else 0
                    high = beats_total - 1 if cause == "EARLY_LAST" else beats_total
                    at = int(self.rng.integers(low, high)) if cause != "MISSING_LAST" else "last"
                    tail = self.rng.choice(["none", "rest", "count"])
                    tail = int(self.rng.integers(0, 6)) if tail == "count" else str(tail)
                    packet["abort"] = dict(cause=cause, at=at, tail=tail,
                                           step=int(self.rng.choice([2, 4, 64])))
                elif kind == "cut":
                    packet["cut"] = int(self.rng.integers(1, beats_total))
                if kind != "abort" and self.rng.random() < 0.3:
                    limit = block_model.config_from_registers(block.active).idle_limit
                    longest = limit - IDLE_GUARD - 1 if limit else 30
                    if longest >= 1:
                        packet["gaps"] = [dict(after=int(self.rng.integers(0, beats_total - 1)),
                                               cycles=int(self.rng.integers(1, longest + 1)))]
                self.op_packet(packet)
            self.collect()

        # close an open packet, then let every packet leave
        if self.block.in_packet is not None:
            if block_model.config_from_registers(self.block.active).conflict():
                self.op_packet(dict(op="packet", cut=1, label="truncates and conflicts"))
            else:
                self.op_gap_claims(dict(count=1))
        if self.sink == 0:
            self.op_sink(dict(percent=100))

    def _random_format(self, step, idle_limit):
        n_log = int(self.rng.choice(step.get("n_log", [0, 1])))
        nsym = int(self.rng.integers(1, 5))
        nss = int(self.rng.integers(1, nsym + 1))
        cover = 0x6CA0 if nsym != 3 else self._cover3(nss)

        # now and then a precursor beyond the prefix, so that packets abort with STREAMS
        precursor = 100 if self.rng.random() < 0.1 else int(self.rng.integers(0, 4))
        return dict(op="config", n_log=n_log, cp_eighth=int(self.rng.integers(0, 2)),
                    nrx=int(self.rng.integers(1, 5)), nss=nss, nsym=nsym,
                    niter=int(self.rng.integers(1, 5)), cover=cover, tone_map="random",
                    density=float(self.rng.uniform(0.3, 1.0)), training="random",
                    lmin=int(self.rng.integers(1, 5)), precursor=precursor, idle_limit=idle_limit)

    def _jam(self, packet, size, nsym):
        """Interferers on random tones and antennas, and some erasures."""
        interferers = []
        for _ in range(int(self.rng.integers(0, 4))):
            count = int(self.rng.integers(1, 5))
            start = int(self.rng.integers(0, size))
            tones = [(start + k) % size for k in range(count)] if self.rng.random() < 0.5 \
                else [int(k) for k in self.rng.integers(0, size, count)]
            antennas = [a for a in range(4) if self.rng.random() < 0.7] or [0]
            interferers.append(dict(tones=tones, level_db=float(self.rng.uniform(5, 35)),
                                    antennas=antennas))
        packet["interferers"] = interferers
        packet["faded"] = bool(self.rng.random() < 0.3)
        erase = []
        for antenna in range(4):
            if self.rng.random() < 0.25:
                erase.append(dict(antenna=antenna, fraction=float(self.rng.uniform(0.01, 0.2)),
                                  symbols=[int(self.rng.integers(0, nsym))]))
        packet["erase"] = erase

    def _cover3(self, nss):
        # rows ++-, +-+ and -++ are independent
        rows = [0b100, 0b010, 0b001]
        return sum(rows[s] << (4 * s) for s in range(nss))

    def op_end(self, step):
        self.emit("END")


def band_used(n_log, first, last):
    """Tones first to last and their images N - last to N - first."""
    size = 64 << n_log
    if not 1 <= first <= last <= size // 2:
        raise CaseError("tone_map band %d to %d at %d tones" % (first, last, size))
    used = np.zeros(size, dtype=bool)
    used[first:last + 1] = True
    used[size - last:size - first + 1] = True
    return used


def flag_names(flags):
    return "+".join(name for name, bit in LINK_FLAGS.items() if flags & bit) or "none"


def tone_samples(step, cfg):
    """Fixed samples: `level` on every tone, antenna and symbol, then each `set` entry.

    An entry puts `value` on its `tones` (or on the tones k with k mod
    every[0] in every[1]) of its `antennas` and `symbols` (all unless given).
    """
    shape = (cfg.nsym, 4, cfg.size)
    level = step.get("level", [100, 0])
    yi = np.full(shape, int(level[0]), dtype=np.int64)
    yq = np.full(shape, int(level[1]), dtype=np.int64)
    for entry in step.get("set", []):
        if "every" in entry:
            period, residues = entry["every"]
            tones = [k for k in range(cfg.size) if k % period in residues]
        else:
            tones = [k for k in entry["tones"] if k < cfg.size]
        antennas = entry.get("antennas", range(4))
        symbols = [n for n in entry.get("symbols", range(cfg.nsym)) if n < cfg.nsym]
        for n in symbols:
            for a in antennas:
                yi[n, a, tones] = int(entry["value"][0])
                yq[n, a, tones] = int(entry["value"][1])
    erase = np.zeros(shape, dtype=bool)
    for spec in step.get("erase", []):
        tones = spec.get("tones", list(range(cfg.size)))
        keep = spec.get("except", [])
        tones = [k for k in tones if k not in keep]
        for n in spec.get("symbols", list(range(cfg.nsym))):
            erase[n, spec["antenna"], tones] = True
    return yi, yq, erase


def detector_marks(packet, excision_en):
    """Names of the detector's cover points that a packet reaches, by the model.

    detected: the detector ran. shared: an antenna has a flag it did not
    raise. saturated: a flag count above 255. no_tones: an antenna with
    known tones after ingest lost them all to flags.
    """
    cfg = packet.cfg
    if not excision_en or cfg.gamma == 0:
        return []
    marks = ["detected"]
    rx = slice(0, cfg.nrx)
    flags, figures = fixed.detect(packet.yi[:, rx], packet.yq[:, rx], packet.erase[:, rx],
                                  cfg.used(), cfg.nsym, cfg.gamma)
    if any((flags[r] & ~figures[r]["own"]).any() for r in range(cfg.nrx)):
        marks.append("shared")
    if any(count > 255 for count in packet.result["flagged"]):
        marks.append("saturated")
    known = cfg.used()[None, :] & ~packet.erase[:, rx].any(axis=0)
    if any(known[r].any() and not (known[r] & ~flags[r]).any() for r in range(cfg.nrx)):
        marks.append("no_tones")
    return marks


def raised_counts(packet, excision_en):
    """Tones that each of the four antennas raises by its own test, by the model."""
    cfg = packet.cfg
    counts = [0] * 4
    if not excision_en or cfg.gamma == 0:
        return counts
    rx = slice(0, cfg.nrx)
    _, figures = fixed.detect(packet.yi[:, rx], packet.yq[:, rx], packet.erase[:, rx],
                              cfg.used(), cfg.nsym, cfg.gamma)
    for r in range(cfg.nrx):
        counts[r] = int(figures[r]["own"].sum())
    return counts


def render_expected(entries):
    out = []
    for entry in entries:
        kind = ["REQUIRED"] if entry["required"] else ["OPTIONAL", str(entry["reset"])]
        out.append(" ".join(["PKT"] + kind + entry.get("marks", [])))
        for tuser, tlast, tdata in entry["beats"]:
            out.append("%04x %d %032x" % (tuser, tlast, tdata))
        out.append("ENDPKT")
    return "\n".join(out) + "\n"


def generate(case):
    """Script, expected packets and expect_links misses, which must agree on every build.

    The detector marks of a packet are those it reaches on every build, since
    a build without excision runs no detector. Only a case with `known_issue`
    can return misses.
    """
    builds = case.get("builds", ["default"])
    results = []
    expected = None
    for build in builds:
        gen = Generator(case, build)
        gen.run(case["steps"])
        if not gen.lines or gen.lines[-1] != "END":
            gen.emit("END")
        plain = [dict(entry, marks=[]) for entry in gen.expected]
        results.append(("\n".join(gen.lines) + "\n", render_expected(plain)))
        if expected is None:
            expected = gen.expected
            misses = gen.misses
        else:
            for entry, other in zip(expected, gen.expected):
                entry["marks"] = [mark for mark in entry["marks"] if mark in other["marks"]]
    for build, result in zip(builds[1:], results[1:]):
        if result != results[0]:
            raise CaseError("build %s expects other results than build %s" % (build, builds[0]))
    return results[0][0], render_expected(expected), misses


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    with open(args.case) as handle:
        case = json.load(handle)
    try:
        script, expected, misses = generate(case)
    except CaseError as error:
        print("%s: %s" % (args.case, error), file=sys.stderr)
        return 1
    for miss in misses:
        print("%s: known issue, %s" % (args.case, miss))
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "script.txt"), "w") as handle:
        handle.write(script)
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        handle.write(expected)

    # One line per miss, and an empty file when nothing missed
    with open(os.path.join(args.out, "misses.txt"), "w") as handle:
        handle.write("".join(miss + "\n" for miss in misses))
    return 0


if __name__ == "__main__":
    sys.exit(main())
