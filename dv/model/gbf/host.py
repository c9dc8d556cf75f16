# Register values, table words and host actions

import numpy as np

from . import fixed

REG = {
    "ID": 0x000, "BUILD": 0x004, "CTRL": 0x008, "STATUS": 0x00C, "COMMIT": 0x010,
    "IRQ_STATUS": 0x014, "IRQ_ENABLE": 0x018, "FAULT_STATUS": 0x020, "FAULT_WORD0": 0x024,
    "FAULT_WORD1": 0x028, "FAULT_POP": 0x02C, "TBL_SEL": 0x030, "TBL_ADDR": 0x034,
    "TBL_DATA": 0x038, "TBL_CRC": 0x03C, "TBL_VALID": 0x040, "TBL_SBE_COUNT": 0x044,
    "WIN_SBE_COUNT": 0x048, "WIN_DBE_COUNT": 0x04C, "LINK_SEL": 0x050, "LINK_GOOD": 0x054,
    "LINK_ERASED": 0x058, "LINK_DROPPED": 0x05C, "LINK_LATE": 0x060, "LINK_FIFO_HWM": 0x064,
    "BUSY_CYCLES": 0x068, "BUDGET_CYCLES": 0x06C, "EVT_STATUS": 0x070, "VOL_STATUS": 0x074,
    "EMPTY_COUNT": 0x078, "REC_LOST_TOTAL": 0x0D0,
    "MODE": 0x100, "EVENTS": 0x104, "LINES": 0x108, "NAPPES": 0x10C, "SAMPLES": 0x110,
    "STEP": 0x114, "SPAN": 0x118, "NAPPE_R0": 0x11C, "NAPPE_DR": 0x120, "PITCH": 0x124,
    "FNUM": 0x128, "SKEW": 0x12C, "ENV_SHIFT": 0x130, "LOG_GAIN": 0x134, "LOG_OFFSET": 0x138,
    "VOL_BASE": 0x13C, "VOL_STRIDE": 0x140, "VOL_RING": 0x144, "TRIG_TIMEOUT": 0x148,
    "EVT_TIMEOUT": 0x14C, "GRID": 0x150, "PLANES": 0x154, "FIR_I": 0x180, "FIR_Q": 0x190,
    "CHMASK": 0x200,
}

ID_VALUE = 0x47424601
CTRL_START = 1
CTRL_STOP = 2


def table_words(setup):
    """Words of every table in load order, as {table ID: list of 32-bit words}."""
    tables = {}
    tables[0] = [int(a) for a in setup.apod]
    tables[1] = [int(g) for g in setup.tgc]
    ref = setup.ref_table
    tables[2] = [int(v) for v in ref.reshape(-1)]

    pos, start = setup.origin_regs
    words = []
    for origin in range(len(pos)):
        ox, oy, oz = (int(v) & 0x3FFFF for v in pos[origin])
        lo0 = int(setup.lo0[origin])
        words += [ox, oy, oz, (int(start[origin]) & 0x3FFFF) | (lo0 << 18)]
    tables[3] = words

    az_sin, az_cos = setup.az_table
    tables[4] = [(int(s) & 0xFFFF) | ((int(c) & 0xFFFF) << 16) for s, c in zip(az_sin, az_cos)]
    el_sin, el_cos = setup.el_table
    tables[5] = [(int(s) & 0xFFFF) | ((int(c) & 0xFFFF) << 16) for s, c in zip(el_sin, el_cos)]
    tables[6] = [az0 | (el0 << 8) | (width << 16) | (height << 24) for az0, el0, width, height in setup.groups]
    tables[7] = [group | (origin << 8) for group, origin in setup.events]
    return tables


def shadow_values(setup):
    """Shadow register writes as (offset, value) in address order."""
    grid_az, grid_el = setup.grid
    regs = [
        (REG["MODE"], setup.mode | (setup.operator << 2) | ({2: 0, 4: 1, 8: 2}[setup.zone_grid] << 4)
         | (setup.passes << 8)),
        (REG["EVENTS"], len(setup.events)),
        (REG["LINES"], setup.lines),
        (REG["NAPPES"], setup.nappes),
        (REG["SAMPLES"], setup.samples),
        (REG["STEP"], setup.step),
        (REG["SPAN"], setup.span),
        (REG["NAPPE_R0"], setup.r0),
        (REG["NAPPE_DR"], setup.dr),
        (REG["PITCH"], setup.pitch_reg),
        (REG["FNUM"], setup.fnum),
        (REG["SKEW"], setup.skew),
        (REG["ENV_SHIFT"], setup.env_shift),
        (REG["LOG_GAIN"], setup.log_gain),
        (REG["LOG_OFFSET"], setup.log_offset & 0xFFFFFFFF),
        (REG["VOL_BASE"], setup.vol_base),
        (REG["VOL_STRIDE"], setup.vol_stride),
        (REG["VOL_RING"], setup.vol_ring),
        (REG["TRIG_TIMEOUT"], setup.trig_timeout),
        (REG["EVT_TIMEOUT"], setup.evt_timeout),
        (REG["GRID"], grid_az | (grid_el << 8)),
        (REG["PLANES"], (grid_el // 2) | ((grid_az // 2) << 8)),
    ]
    for word in range(4):
        regs.append((REG["FIR_I"] + 4 * word,
                     (int(setup.fir_i[2 * word]) & 0xFFFF) | ((int(setup.fir_i[2 * word + 1]) & 0xFFFF) << 16)))
    for word in range(4):
        regs.append((REG["FIR_Q"] + 4 * word,
                     (int(setup.fir_q[2 * word]) & 0xFFFF) | ((int(setup.fir_q[2 * word + 1]) & 0xFFFF) << 16)))
    mask = np.asarray(setup.chmask, dtype=np.int64)
    for word in range(setup.n_ch // 32):
        bits = sum(int(mask[32 * word + bit]) << bit for bit in range(32))
        regs.append((REG["CHMASK"] + 4 * word, bits))
    return regs


class HostList:
    """Host actions in the text form of host.txt."""

    def __init__(self):
        self.lines = []

    def write(self, offset, value):
        self.lines.append(f"W {offset:03x} {value & 0xFFFFFFFF:08x}")

    def write_error(self, offset, value):
        self.lines.append(f"WE {offset:03x} {value & 0xFFFFFFFF:08x}")

    def read(self, offset, value, mask=0xFFFFFFFF):
        self.lines.append(f"R {offset:03x} {value & mask:08x} {mask:08x}")

    def read_at(self, offset, value, mask, clocks):
        """Read with the address taken exactly clocks after the B response of the last write is valid."""
        self.lines.append(f"READ_AT {offset:03x} {value & mask:08x} {mask:08x} {clocks:x}")

    def delay(self, count, register=None):
        for _ in range(count):
            self.read(REG["STATUS"] if register is None else register, 0, 0)

    def wait_volume(self, count):
        self.lines.append(f"WAIT_VOLUME {count:x}")

    def wait_stopped(self):
        self.lines.append("WAIT_STOPPED")

    def drain_stopped(self):
        self.lines.append("DRAIN_STOPPED")

    def drain_volume(self, count):
        self.lines.append(f"DRAIN_VOLUME {count:x}")

    def restart_stopped(self):
        self.lines.append("RESTART_STOPPED")

    def wait_stream(self, planes):
        self.lines.append(f"WAIT_STREAM {planes:x}")

    def stream_ready(self, percent):
        self.lines.append(f"STREAM_READY {percent:x}")

    def check_records(self):
        self.lines.append("CHECK_RECORDS")

    def load_table(self, table, words):
        self.write(REG["TBL_SEL"], table)
        for word in words:
            self.write(REG["TBL_DATA"], word)
        self.write(REG["TBL_CRC"], fixed.table_crc(words))

    def load_tables(self, setup):
        for table, words in sorted(table_words(setup).items()):
            self.load_table(table, words)

    def inject_table(self, table, word):
        self.lines.append(f"INJECT_TBL {table:x} {word:x}")

    def plant_table(self, table, word):
        self.lines.append(f"PLANT_TBL {table:x} {word:x}")

    def inject_fetch(self, table, word):
        self.lines.append(f"INJECT_FETCH {table:x} {word:x}")

    def irq(self, level):
        self.lines.append(f"IRQ {level:x}")

    def shadow(self, setup):
        for offset, value in shadow_values(setup):
            self.write(offset, value)

    def text(self):
        return "\n".join(self.lines) + "\n"
