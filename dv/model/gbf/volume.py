# Sequencer, link faults, records and volumes in memory

import math
from dataclasses import dataclass, field

import numpy as np

from . import fixed

LINK_KINDS = ("crc", "index", "drop", "malformed", "stale", "short", "long", "stop", "overflow",
              "type", "lone", "pair", "tail", "sole", "inner", "request", "overrate")
ERASE_TYPE = {"crc": "01", "index": "0x", "malformed": "02", "short": "03", "long": "03",
              "overflow": "03", "type": "02", "inner": "02"}

# Kinds that name a control word type, which a ninth field gives
TYPED_KINDS = ("type", "lone", "pair", "tail", "sole", "inner", "request")
CTRL_TYPES = (0,) + tuple(range(3, 16))
PORT_FIFO_WORDS = 32

# A word sent this close to a trigger may still be in the port FIFO when the trigger comes
LEAD_CLOCKS_MIN = 30

# Words of a frame, and the core clocks by which a header reaches the core after it is due
FRAME_WORDS = 130
HEADER_LATENCY_MAX = 16

# Clocks kept between a frame's header or trailer and a deadline that the frame table orders
ORDER_MARGIN = 8


class OptionalRecord(tuple):
    """Record that may be missing, because its fault and the end of its event come too close to order."""


def record(kind, unit, index, event_id, volume, detail):
    """Record words as hex text, with x nibbles for fields given as None."""
    kind_text = kind if isinstance(kind, str) else f"{kind:02x}"
    index_text = "xxx" if index is None else f"{index & 0xFFF:03x}"
    event_text = "xx" if event_id is None else f"{event_id & 0xFF:02x}"
    volume_text = "xxxx" if volume is None else f"{volume & 0xFFFF:04x}"
    detail_text = "xxxx" if detail is None else f"{detail & 0xFFFF:04x}"
    unit_text = "x" if unit is None else f"{unit:x}"
    return f"{kind_text}{unit_text}{index_text}{event_text}", f"{volume_text}{detail_text}"


@dataclass
class Faults:
    link: dict = field(default_factory=dict)
    trig: set = field(default_factory=set)
    axi: list = field(default_factory=list)
    axi_read: list = field(default_factory=list)
    axi_volume: list = field(default_factory=list)
    win: dict = field(default_factory=dict)
    win_records: list = field(default_factory=list)
    watchdog: dict = field(default_factory=dict)
    lead: dict = field(default_factory=dict)

    @classmethod
    def parse(cls, lines):
        faults = cls()
        for line in lines:
            words = line.split()
            if not words:
                continue
            if words[0] == "LINK":
                volume, pass_index, event, attempt, port, frame = (int(w) for w in words[1:7])
                if words[7] not in LINK_KINDS:
                    raise ValueError(f"unknown link fault kind in '{line}'")
                if (len(words) == 9) != (words[7] in TYPED_KINDS) or len(words) > 9:
                    raise ValueError(f"'{line}' needs a control word type exactly when its kind is "
                                     f"{' or '.join(TYPED_KINDS)}")
                if len(words) == 9 and int(words[8]) not in CTRL_TYPES:
                    raise ValueError(f"'{line}' gives type {words[8]}, a header or a trailer")
                key = (volume, pass_index, event, attempt)
                faults.link.setdefault(key, []).append((port, frame, words[7]))
            elif words[0] == "LEAD":
                if len(words) != 8:
                    raise ValueError(f"'{line}' needs an attempt, a port, a clock count and a control word type")
                volume, pass_index, event, attempt, port, clocks, ctrl_type = (int(w) for w in words[1:8])
                if ctrl_type not in CTRL_TYPES:
                    raise ValueError(f"'{line}' gives type {ctrl_type}, a header or a trailer")
                key = (volume, pass_index, event, attempt)
                faults.lead.setdefault(key, []).append((port, clocks, ctrl_type))
            elif words[0] == "TRIG":
                faults.trig.add(tuple(int(w) for w in words[1:5]))
            elif words[0] == "WIN":
                volume, pass_index, event, attempt, channel, sample = (int(w) for w in words[1:7])
                faults.win.setdefault((volume, pass_index, event, attempt), []).append((channel, sample))
            elif words[0] == "AXI":
                if words[2] not in ("slverr", "decerr"):
                    raise ValueError(f"unknown AXI response in '{line}'")
                faults.axi.append((int(words[1]), words[2]))
            elif words[0] == "AXIV":
                if len(words) != 5 or words[3] not in ("slverr", "decerr"):
                    raise ValueError(f"'{line}' needs a volume, a burst, slverr or decerr and a delay")
                faults.axi_volume.append((int(words[1]), int(words[2]), words[3], int(words[4])))
            elif words[0] == "AXIRD":
                if words[2] not in ("slverr", "decerr"):
                    raise ValueError(f"unknown AXI response in '{line}'")
                faults.axi_read.append((int(words[1]), words[2]))
            else:
                raise ValueError(f"unknown fault '{line}'")
        return faults


@dataclass
class LinkCounters:
    good: int = 0
    erased: int = 0
    dropped: int = 0
    late: int = 0


def link_attempt(setup, port_faults, event_id, volume, counters, timing, watchdog=None, carried=()):
    """Slot outcomes of one event attempt; returns (erased map, records, failed).

    watchdog is the EVT_TIMEOUT of an attempt that the event watchdog ends. A deadline
    two clocks or more before it is recorded, one two clocks or more after it is not, and
    one in between gives an optional record. carried names the ports on which a malformed
    frame from before the trigger is still open, which the trigger has dropped and counted.
    """
    frames = setup.samples // 16
    erased = np.zeros((setup.ports, frames), dtype=bool)
    records = []
    by_port = {}
    for port, frame, kind in port_faults:
        if port >= setup.ports or frame >= frames:
            raise ValueError(f"link fault outside the event: port {port}, frame {frame}")
        if frame in by_port.setdefault(port, {}):
            raise ValueError(f"two faults on port {port} frame {frame}")
        by_port[port][frame] = kind

    # Find the deadline misses of each port
    missed = {}
    events = []
    for port in range(setup.ports):
        kinds = by_port.get(port, {})
        stop = min([frame for frame, kind in kinds.items() if kind == "stop"], default=frames)
        frame = 0
        while frame < frames:
            kind = kinds.get(frame)
            if frame >= stop:
                missed.setdefault(frame, []).append(port)
                frame += 1
                continue
            if kind in ERASE_TYPE:
                events.append((frame, port, "erase", ERASE_TYPE[kind]))
                if kind == "inner":
                    # The word closes the frame, so the rest of its words are one run outside a frame
                    counters[port].dropped += 1
                frame += 1
            elif kind == "lone" and frame == 0 and port in carried:
                # The word falls inside the frame still open from before the trigger and closes
                # it, so frame 0 opens a frame of its own
                events.append((frame, port, "good", None))
                frame += 1
            elif kind in ("lone", "pair"):
                # The next header closes the malformed frame, which erases this slot, so the frame
                # itself comes in earlier than expected and is dropped. The second word of a pair
                # falls inside that frame and opens none.
                events.append((frame, port, "erase", "02"))
                counters[port].dropped += 1
                frame += 1
            elif kind == "tail":
                # The word after this trailer opens a malformed frame. The next header closes it and
                # erases the next slot, and that frame is dropped. After the last frame the word is
                # still open at the next trigger, which drops it.
                events.append((frame, port, "good", None))
                counters[port].dropped += 1
                follower = frame + 1
                if follower < frames:
                    if follower in kinds:
                        raise ValueError(f"fault right after a tail on port {port} frame {frame}")
                    events.append((follower, port, "erase", "02"))
                frame += 2
            elif kind == "request":
                # The word sent with the transmit request opens a malformed frame that is still
                # open at the trigger, which drops and counts it. Frame 0 itself is good.
                if frame != 0:
                    raise ValueError(f"a request word on port {port} must name frame 0, not {frame}")
                counters[port].dropped += 1
                events.append((frame, port, "good", None))
                frame += 1
            elif kind == "sole":
                # The word takes the place of the frame, and the next header closes it before
                # the deadline of this slot
                follower = frame + 1
                if follower >= stop or follower >= frames or follower in kinds:
                    raise ValueError(f"a sole control word on port {port} frame {frame} needs a "
                                     "frame without a fault after it")
                events.append((frame, port, "erase", "02"))
                frame += 1
            elif kind == "overrate":
                # Frame j runs at twice the link rate and frame j + 1 is withheld
                if frame + 2 >= min(stop, frames) or frame + 1 in kinds or frame + 2 in kinds:
                    raise ValueError(f"an overrate frame on port {port} frame {frame} needs two more "
                                     "frames without a fault after it")
                events += overrate_events(setup, timing, port, frame, skew_of(timing, port))
                frame += 3
            elif kind in ("drop", "stale"):
                if kind == "stale":
                    counters[port].dropped += 1
                follower = frame + 1
                if follower < stop and follower < frames:
                    if follower in kinds:
                        raise ValueError(f"fault right after a {kind} on port {port} frame {frame}")
                    if setup.skew < 128 + timing["frame_latency_max"] + 16:
                        raise ValueError("a gap needs SKEW above 128 + frame_latency_max + 16")
                    events.append((follower, port, "gap", frame))
                    frame += 2
                else:
                    missed.setdefault(frame, []).append(port)
                    frame += 1
            else:
                events.append((frame, port, "good", None))
                frame += 1
    for frame, ports in missed.items():
        for port in ports:
            events.append((frame, port, "late", None))

    # Replay in time order, each deadline after its own trailer
    order = {"good": 0, "erase": 0, "gap": 0, "late": 1}
    events.sort(key=lambda item: (item[0], order[item[2]], item[1]))
    failed = False
    for frame, port, what, extra in events:
        if what == "good":
            counters[port].good += 1
        elif what == "erase":
            erased[port, frame] = True
            counters[port].erased += 1
            records.append(record(extra, fixed.UNIT_LNK, port, event_id, volume, frame))
        elif what == "gap":
            erased[port, extra:frame + 1] = True
            counters[port].erased += frame + 1 - extra
            records.append(record(fixed.FT_SEQ_GAP, fixed.UNIT_LNK, port, event_id, volume, extra))
        else:
            deadline = (frame + 1) * 128 + setup.skew
            if watchdog is not None and deadline >= watchdog + 2:
                continue
            erased[port, frame] = True
            counters[port].erased += 1
            counters[port].late += 1
            late = record(fixed.FT_DEADLINE, fixed.UNIT_LNK, port, event_id, volume, frame)
            if watchdog is not None and deadline > watchdog - 2:
                late = OptionalRecord(late)
            records.append(late)
            # Only a loss of every port at frame 0 fails the event ("Frame handling")
            if frame == 0 and len(missed[frame]) == setup.ports and port == missed[frame][-1]:
                records.append(record(fixed.FT_PORTS_LOST, fixed.UNIT_LNK, 0, event_id, volume, frame))
                failed = True
                break
    return erased, records, failed


def skew_of(timing, port):
    return timing.get("link_skew", {}).get(port, 0)


def overrate_events(setup, timing, port, frame, skew):
    """Slot outcomes of frames j to j + 2 of a port whose frame j is sent at twice the link rate and
    whose frame j + 1 is not sent.

    The port FIFO drops payload words, so frame j arrives with a good CRC but the wrong length.
    Each header and trailer is placed in the clock window in which the core can see it, and the
    frame table of the specification is walked over those times and the deadlines.
    """
    ratio = timing["core_clk_mhz"] / timing["link_clk_mhz"]
    fast = ratio / 2
    start = 128 * frame + skew
    burst = math.ceil(FRAME_WORDS * fast)
    later = 128 * (frame + 2) + skew
    sent = [
        (frame, (start, start + HEADER_LATENCY_MAX),
         (start + math.floor((FRAME_WORDS - 1) * fast), start + burst + PORT_FIFO_WORDS + HEADER_LATENCY_MAX),
         "03"),
        (frame + 2, (later, later + HEADER_LATENCY_MAX),
         (later + math.floor((FRAME_WORDS - 1) * ratio), 128 * (frame + 3) + timing["frame_latency_max"]),
         None),
    ]
    return walk_frame_table(setup, port, frame, frame + 2, sent)


def walk_frame_table(setup, port, first, last, sent):
    """Outcomes of slots first to last of one port, by the frame table, as link_attempt events.

    sent holds (slot, header window, trailer window, record type or None for a good frame), with
    each window the earliest and latest clock after the trigger in which the core sees the word.
    The slot first is expected before the first of these frames. A header or trailer whose window
    comes within ORDER_MARGIN clocks of a deadline cannot be ordered, and the case is refused.
    """
    deadlines = {slot: (slot + 1) * 128 + setup.skew for slot in range(first, last + 1)}
    steps = []
    for slot, header, trailer, verdict in sent:
        for what, (early, late) in (("header", header), ("trailer", trailer)):
            for other, deadline in deadlines.items():
                if early - ORDER_MARGIN <= deadline <= late + ORDER_MARGIN:
                    raise ValueError(f"the {what} of frame {slot} on port {port} may meet the deadline of "
                                     f"slot {other}, clocks {early} to {late} against {deadline}")
            steps.append((late, 0, what, slot, verdict))
    steps += [(deadline, 1, "deadline", slot, None) for slot, deadline in deadlines.items()]
    steps.sort(key=lambda item: (item[0], item[1]))

    expected = first
    written = {}
    events = []
    for _, _, what, slot, verdict in steps:
        if expected > last:
            break
        if what == "header":
            written[slot] = slot == expected
        elif what == "deadline":
            if slot == expected:
                events.append((slot, port, "late", None))
                expected += 1
        elif verdict is not None:
            events.append((expected, port, "erase", verdict))
            expected += 1
        elif written[slot] and slot == expected:
            events.append((slot, port, "good", None))
            expected += 1
        elif slot >= expected:
            # A good frame later than expected, or one whose slot passed its deadline while it came
            events.append((slot, port, "gap", expected))
            expected = slot + 1
    if expected <= last:
        raise ValueError(f"slots {expected} to {last} of port {port} are left undecided")
    return events


@dataclass
class Attempt:
    volume: int
    pass_index: int
    event: int
    attempt: int
    event_id: int
    outcome: str


@dataclass
class VolumeRun:
    number: int
    aborted: bool = False
    abort_event: tuple = None
    abort_burst: int = None
    abort_at_fetch: bool = False
    done: dict = field(default_factory=dict)
    failed: set = field(default_factory=set)
    masks: dict = field(default_factory=dict)
    frames_settled: bool = True


def bursts_per_event(setup, pass_index):
    brick = setup.brick()
    if setup.passes == 1 or pass_index == setup.passes - 1:
        return brick // 256
    return brick // 64


def read_bursts_per_event(setup, pass_index):
    """Record bursts read by an event: every pass but the first reads its records."""
    if setup.passes == 1 or pass_index == 0:
        return 0
    return setup.brick() // 64


def record_address(setup, volume, group, burst):
    base = setup.vol_base + (volume % setup.vol_ring) * setup.vol_stride
    return base + 256 + 256 * setup.brick() + 4 * group * setup.brick() + 256 * burst


def burst_address(setup, volume, pass_index, group, burst):
    base = setup.vol_base + (volume % setup.vol_ring) * setup.vol_stride
    brick = setup.brick()
    if setup.passes == 1 or pass_index == setup.passes - 1:
        return base + 256 + group * brick + 256 * burst
    return base + 256 + 256 * brick + 4 * group * brick + 256 * burst


def run_sequence(setup, faults, volumes, timing, first=0, ids_known=True, health=None):
    """Walk every volume, pass, event and attempt; returns runs, attempts, records, counters.

    A window fault leaves a record without its detail in faults.win_records, to be completed
    when the event is beamformed.
    """
    counters = [LinkCounters() for _ in range(setup.ports)]
    records = []
    attempts = []
    runs = []
    event_id = 0
    bursts = 0
    reads = 0
    bursts_known = True
    pending = sorted(faults.axi)
    pending_reads = sorted(faults.axi_read)
    if setup.passes > 1 and pending and (setup.lines * setup.nappes) % 256:
        raise ValueError("an AXI fault in a compound volume needs L x N to be a multiple of 256")

    last_key = None
    leads_sent = set()
    pending_volume = sorted(faults.axi_volume)
    for volume in range(first, first + volumes):
        run = VolumeRun(number=volume)
        volume_bursts = 0
        volume_bursts_known = True
        for pass_index in range(setup.passes):
            for event in range(len(setup.events)):
                if run.aborted:
                    # A port that stops after frame 0 in an event that the abort ends before its
                    # deadlines writes no record, so only those faults may follow an abort
                    for attempt in range(3):
                        key = (volume, pass_index, event, attempt)
                        if key in faults.trig or \
                                any(kind != "stop" or frame == 0 for _, frame, kind in faults.link.get(key, [])):
                            raise ValueError("fault after an AXI abort in the same volume")
                    continue
                group = setup.events[event][0]
                success = None
                for attempt in range(3):
                    current = event_id if ids_known else None
                    event_id = (event_id + 1) & 0xFF
                    key = (volume, pass_index, event, attempt)
                    mask = health.attempt_mask(volume) if health else None
                    if key in faults.trig:
                        if key in faults.link or key in faults.lead:
                            raise ValueError("link faults on an attempt whose trigger is lost")
                        records.append(record(fixed.FT_TRIG_LOST, fixed.UNIT_SEQ, 0, current, volume, event))
                        attempts.append(Attempt(volume, pass_index, event, attempt, current, "trigger lost"))
                        continue
                    watchdog = faults.watchdog.get(key)
                    carried = carried_ports(setup, faults, key, last_key)
                    count_lead_words(setup, faults, key, last_key, counters, timing)
                    leads_sent.add(key)
                    last_key = key
                    link_first = len(records)
                    erased, link_records, failed = link_attempt(setup, faults.link.get(key, []), current,
                                                                volume, counters, timing, watchdog=watchdog,
                                                                carried=carried)
                    records.extend(link_records)
                    if watchdog is not None and not failed:
                        bursts_known = False
                        volume_bursts_known = False
                        records.append(record(fixed.FT_EVT_WDOG, fixed.UNIT_SEQ, group, current, volume, event))
                        attempts.append(Attempt(volume, pass_index, event, attempt, current, "watchdog"))
                        continue
                    if failed:
                        # A failed attempt may have written part of its bursts
                        bursts_known = False
                        volume_bursts_known = False
                        attempts.append(Attempt(volume, pass_index, event, attempt, current, "ports lost"))
                        continue
                    attempts.append(Attempt(volume, pass_index, event, attempt, current, "done"))
                    for channel, sample in faults.win.get(key, []):
                        faults.win_records.append((len(records), key, channel, sample))
                        records.append(record(fixed.FT_WIN_DBE, None, channel, current, volume, None))
                    if health:
                        run.masks[(pass_index, event)] = mask
                        records.extend(health.check(volume, pass_index, event, current, erased))
                    success = erased
                    break
                if success is None:
                    records.append(record(fixed.FT_EVT_FAILED, fixed.UNIT_SEQ, group, current, volume, event))
                    run.failed.add((pass_index, event))
                    continue
                run.done[(pass_index, event)] = success

                # Count the write bursts and find an AXI error
                count = bursts_per_event(setup, pass_index)
                for number, response in list(pending):
                    if number < bursts:
                        raise ValueError(f"AXI fault on burst {number}, which is a header burst")
                    if number >= bursts + count:
                        continue
                    if not bursts_known:
                        raise ValueError("AXI fault after a failed attempt or an abort: its burst is not defined")
                    pending.remove((number, response))
                    abort_on_write(setup, run, records, pass_index, event, group, number - bursts, response)
                    ids_known = False
                    bursts_known = False
                    break
                if not run.aborted:
                    bursts += count

                # Find an AXI error on a write burst counted within the volume
                for number, burst_in_volume, response, _ in list(pending_volume):
                    if run.aborted or number != volume or burst_in_volume >= volume_bursts + count:
                        continue
                    if not volume_bursts_known or burst_in_volume < volume_bursts:
                        raise ValueError(f"AXI fault on burst {burst_in_volume} of volume {volume}: "
                                         "its burst is not defined")
                    pending_volume.remove((number, burst_in_volume, response, _))
                    burst = burst_in_volume - volume_bursts
                    optional_after_abort(setup, records, link_first, pass_index, event, burst)
                    abort_on_write(setup, run, records, pass_index, event, group, burst, response)
                    ids_known = False
                    bursts_known = False
                    break
                volume_bursts += count

                # Count the record read bursts and find an AXI error on one. No output burst of
                # the aborted event is listed, because which of them were issued before the error
                # response depends on the timing.
                count = read_bursts_per_event(setup, pass_index)
                for number, response in list(pending_reads):
                    if run.aborted or number >= reads + count:
                        continue
                    if not bursts_known:
                        raise ValueError("AXI read fault after a failed attempt or an abort: its burst is not defined")
                    pending_reads.remove((number, response))
                    address = record_address(setup, volume, group, number - reads)
                    kind = fixed.FT_AXI_SLVERR if response == "slverr" else fixed.FT_AXI_DECERR
                    records.append(record(kind, fixed.UNIT_CMP, 0, None, volume, (address >> 8) & 0xFFFF))
                    run.aborted = True
                    run.abort_event = (pass_index, event)
                    run.abort_burst = 0
                    run.frames_settled = False
                    ids_known = False
                    bursts_known = False
                    break
                if not run.aborted:
                    reads += count
        bursts += 1
        runs.append(run)
    if pending:
        raise ValueError(f"AXI faults {pending} do not fall on a voxel burst of the run")
    if pending_reads:
        raise ValueError(f"AXI read faults {pending_reads} do not fall on a record burst of the run")
    # No trigger follows the last attempt to drop a word left open after its last trailer
    frames = setup.samples // 16
    for port, frame, kind in faults.link.get(last_key, []):
        if kind == "tail" and frame == frames - 1:
            raise ValueError(f"a tail on port {port} after the last frame of the run is never counted")
    if pending_volume:
        raise ValueError(f"AXI faults {pending_volume} do not fall on a voxel burst of their volumes")
    if set(faults.lead) - leads_sent:
        raise ValueError(f"lone words before {sorted(set(faults.lead) - leads_sent)}, attempts that get no trigger")
    return runs, attempts, records, counters


def carried_ports(setup, faults, key, previous):
    """Ports on which a malformed frame opened before the trigger of `key` is still open at it.

    A lone word before the trigger opens one, and so does a word after the trailer of the last
    frame of the attempt before. A word before the trigger of the attempt before stays open
    when that attempt sent no frame on its port.
    """
    frames = setup.samples // 16
    ports = {port for port, _, _ in faults.lead.get(key, [])}
    ports |= {port for port, frame, kind in faults.link.get(previous, [])
              if kind == "tail" and frame == frames - 1}
    return ports | lead_left_open(faults, previous)


def lead_left_open(faults, previous):
    """Ports whose word before the trigger of `previous` is still open, because they sent no frame in it"""
    before = faults.link.get(previous, [])
    return {port for port, _, _ in faults.lead.get(previous, []) if (port, 0, "stop") in before}


def count_lead_words(setup, faults, key, previous, counters, timing):
    """Count the lone control words sent before the trigger of an attempt.

    Each word opens a malformed frame that is still open at the trigger, which drops and counts it
    with no record and no slot change. The testbench sends the word once the request is accepted.
    A frame open at a trigger stays open on its port until a word closes it, so a word that follows
    the word of the attempt before on a port that sent no frame since closes that frame and opens
    none, and adds no count.
    """
    frames = setup.samples // 16
    left_open = lead_left_open(faults, previous)
    ports = [port for port, _, _ in faults.lead.get(key, [])]
    if len(set(ports)) != len(ports):
        raise ValueError(f"two lone words on one port before the trigger of {key}")
    for port, clocks, _ in faults.lead.get(key, []):
        if port >= setup.ports:
            raise ValueError(f"lone word on port {port}, which the build does not have")
        if not LEAD_CLOCKS_MIN <= clocks < timing["trig_delay"]:
            raise ValueError(f"a lone word {clocks} clocks before the trigger of {key} must come between "
                             f"{LEAD_CLOCKS_MIN} and {timing['trig_delay'] - 1} clocks before it")
        if (port, frames - 1, "tail") in faults.link.get(previous, []):
            raise ValueError(f"a lone word before {key} falls inside the frame that a tail on port {port} "
                             "leaves open")
        if port not in left_open:
            counters[port].dropped += 1


def abort_on_write(setup, run, records, pass_index, event, group, burst, response):
    """Write the record of an AXI error on write burst `burst` of an event and abort the volume."""
    address = burst_address(setup, run.number, pass_index, group, burst)
    kind = fixed.FT_AXI_SLVERR if response == "slverr" else fixed.FT_AXI_DECERR
    records.append(record(kind, fixed.UNIT_CMP, 0, None, run.number, (address >> 8) & 0xFFFF))
    run.aborted = True
    run.abort_event = (pass_index, event)
    run.abort_burst = burst
    last = burst == bursts_per_event(setup, pass_index) - 1
    run.frames_settled = setup.passes == 1 and not last and decided_before_error(setup, pass_index, event, burst)


def decided_before_error(setup, pass_index, event, burst):
    """Tell whether every slot of an event is decided before an error on its output burst `burst`.

    The last voxel of the burst belongs to nappe m, which issues only once the slot that holds
    hi(m) is decided, and slots are decided in order. When that slot is the last one, no frame of
    the event comes after the abort. The caller leaves out the last burst of an event, whose error
    can come after the next transmit request and abort the next event with its frames.
    """
    lo0 = int(setup.lo0[setup.origin_of(pass_index, event)])
    frames = setup.samples // 16
    last_voxel = min(256 * (burst + 1), setup.lines * setup.nappes) - 1
    nappe = last_voxel // setup.lines
    high = lo0 + ((nappe * setup.step) >> 4) + setup.span - 1
    return high >= 16 * (frames - 1)


def optional_after_abort(setup, records, first, pass_index, event, burst):
    """Make optional the deadline records of an aborted event that may come after its abort.

    The failing burst holds output nappe m at most, which the envelope unit emits when input
    nappe m + 4 arrives, or at the flush after the last nappe. That nappe issues only once the
    slot that holds its hi(n) is decided, so the error cannot come before the deadline of that
    slot. A later deadline may come after the abort, which ends the frame handling without a
    record.
    """
    lo0 = int(setup.lo0[setup.origin_of(pass_index, event)])
    frames = setup.samples // 16
    last_voxel = min(256 * (burst + 1), setup.lines * setup.nappes) - 1
    nappe = min(last_voxel // setup.lines + 4, setup.nappes - 1)
    high = lo0 + ((nappe * setup.step) >> 4) + setup.span - 1
    decided = (min(high // 16, frames - 1) + 1) * 128 + setup.skew
    for position in range(first, len(records)):
        item = records[position]
        if item[0][:2] == f"{fixed.FT_DEADLINE:02x}" and (int(item[1][4:], 16) + 1) * 128 + setup.skew > decided:
            records[position] = OptionalRecord(item)


def group_valid(setup, run, group):
    """Header valid bit of a group: 1, 0 or None when timing decides."""
    keys = [(p, e) for p in range(setup.passes) for e, entry in enumerate(setup.events) if entry[0] == group]
    if not keys:
        return 0
    if any(key in run.failed for key in keys):
        return 0
    if not run.aborted:
        return 1
    if all(key < run.abort_event and key in run.done for key in keys):
        return 1

    # An event after a table error in its own fetch never starts
    if run.abort_at_fetch:
        return 0
    return None


def header_words(setup, run):
    """64 header words as hex text (x nibbles where timing decides)."""
    words = [f"{0:08x}"] * 64
    words[0] = f"{0x47424656:08x}"
    words[1] = f"{run.number & 0xFFFFFFFF:08x}"
    words[2] = f"{(0 if run.aborted else 1) | (setup.mode << 8) | (len(setup.events) << 16):08x}"
    words[3] = f"{(setup.lines & 0xFF) | (setup.nappes << 16):08x}"
    valid = [group_valid(setup, run, group) for group in range(256)]
    for word in range(8):
        nibbles = []
        for nibble in range(7, -1, -1):
            bits = valid[32 * word + 4 * nibble:32 * word + 4 * nibble + 4]
            if any(bit is None for bit in bits):
                nibbles.append("x")
            else:
                nibbles.append(f"{sum(bit << i for i, bit in enumerate(bits)):x}")
        words[8 + word] = "".join(nibbles)
    return words


def known_bytes(setup, run, group):
    """Leading output bytes of a group's brick that the volume is known to hold."""
    brick = setup.brick()
    out_pass = setup.passes - 1
    keys = [(out_pass, e) for e, entry in enumerate(setup.events) if entry[0] == group]
    if not keys or any((p, e) in run.failed for p in range(setup.passes) for _, e in keys):
        return 0
    if not run.aborted:
        return brick
    known = 0
    for key in keys:
        if key < run.abort_event and key in run.done:
            known = brick
        elif key == run.abort_event:
            known = max(known, 256 * run.abort_burst)
    return known


def memory_lines(setup, run, bricks):
    """Expected 16-byte words of a volume as (address, 32 hex digits) pairs.

    bricks maps a group to its output bytes [n][l]. Only the part of each brick
    that the volume is known to hold is listed.
    """
    base = setup.vol_base + (run.number % setup.vol_ring) * setup.vol_stride
    lines = []
    words = header_words(setup, run)
    for row in range(16):
        text = "".join(words[4 * row + k] for k in (3, 2, 1, 0))
        lines.append((base + 16 * row, text))

    brick = setup.brick()
    for group in sorted(bricks):
        data = np.zeros(brick, dtype=np.uint8)
        data[:setup.lines * setup.nappes] = np.asarray(bricks[group], dtype=np.uint8).reshape(-1)
        start = base + 256 + group * brick
        for offset in range(0, known_bytes(setup, run, group), 16):
            lines.append((start + offset, bytes(data[offset:offset + 16][::-1]).hex()))
    return lines
