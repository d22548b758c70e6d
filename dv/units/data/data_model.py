from collections import deque
from dataclasses import dataclass, field

from units.include_params import P
from units.include_params import field as bits

LANES = P["CPT_LANES"]
TBANKS = P["CPT_TBANKS"]
TEXELS = P["CPT_TEXELS"]
SETWAYS = P["CPT_SETS"] * P["CPT_WAYS"]
LINES = P["CPT_LINES"]
ENTRIES = LANES * TBANKS
PEND_DEPTH = P["CPT_PEND_DEPTH"]
RETURN_CREDITS = P["CPT_RETQ_DEPTH"]
ROW_BITS = P["CPT_DROW_BITS"]
ELEMENT_BITS = P["CPT_ELEM_W"]
SB_W = P["SB_W"]

ELEM_4B = P["CPT_ELEM_4B"]
ELEM_8B = P["CPT_ELEM_8B"]
ELEM_16B = P["CPT_ELEM_16B"]
ECLASSES = (ELEM_4B, ELEM_8B, ELEM_16B)
ECLASS_NAMES = {ELEM_4B: "4-byte", ELEM_8B: "8-byte", ELEM_16B: "16-byte"}

FORMATS_OF_CLASS = {
    ELEM_4B: (P["CPT_FMT_RGBA8_UNORM"], P["CPT_FMT_RGBA8_SNORM"], P["CPT_FMT_RGBA8_SRGB"], P["CPT_FMT_RGB10A2"],
              P["CPT_FMT_RG16"], P["CPT_FMT_R32F"]),
    ELEM_8B: (P["CPT_FMT_RGBA16F"], P["CPT_FMT_BC1"], P["CPT_FMT_BC4"]),
    ELEM_16B: (P["CPT_FMT_BC3"], P["CPT_FMT_BC5"]),
}
CLASS_OF_FORMAT = {fmt: eclass for eclass, formats in FORMATS_OF_CLASS.items() for fmt in formats}
# 32-bit columns an element of the class can start at, and its width in bits
COLUMNS_OF_CLASS = {ELEM_4B: tuple(range(8)), ELEM_8B: (0, 2, 4, 6), ELEM_16B: (0, 4)}
WIDTH_OF_CLASS = {ELEM_4B: 32, ELEM_8B: 64, ELEM_16B: 128}

# the documents leave these two timings open: a pass that leaves the queue in cycle i pulses
# pd_credit in cycle i + 1, and a return credit that arrives in cycle t can be spent from t + 1
PD_CREDIT_DELAY = 1
RET_CREDIT_DELAY = 1


def mask(width):
    return (1 << width) - 1


def line_number(tbank, setway):
    return tbank * SETWAYS + setway


@dataclass
class Texel:
    tbank: int
    parity: int
    column: int


@dataclass
class PendingPass:
    """One pending-queue entry. lines maps entry (lane * 8 + tbank) to {set, way}, release
    names the entries whose reference the pass releases, texels maps lane * 8 + k to Texel."""

    slot: int = 0
    err: bool = False
    qfirst: bool = True
    qlast: bool = True
    lines: dict = field(default_factory=dict)
    release: set = field(default_factory=set)
    texels: dict = field(default_factory=dict)
    sideband: int = 0
    # bits of entries that the record leaves undefined (invalid line entries, disabled texels)
    junk_lines: int = 0
    junk_texels: int = 0
    name: str = ""

    @property
    def format(self):
        return bits(self.sideband, P["SB_FMT_LSB"], 5)

    @property
    def eclass(self):
        return CLASS_OF_FORMAT[self.format]

    def line_keys(self):
        """(tbank, setway) of every line the pass names, once each."""
        return sorted({(entry % TBANKS, setway) for entry, setway in self.lines.items()})

    def pack(self):
        value = self.slot << P["PD_SLOT_LSB"]
        value |= int(self.err) << P["PD_ERR_BIT"]
        value |= int(self.qfirst) << P["PD_QFIRST_BIT"]
        value |= int(self.qlast) << P["PD_QLAST_BIT"]
        line_field = self.junk_lines
        for entry, setway in self.lines.items():
            word = 1 << P["PL_VALID_BIT"]
            word |= (setway >> 2) << P["PL_SET_LSB"]
            word |= (setway & 3) << P["PL_WAY_LSB"]
            line_field &= ~(mask(P["PL_W"]) << (entry * P["PL_W"]))
            line_field |= word << (entry * P["PL_W"])
        for entry in range(ENTRIES):
            if entry not in self.lines:
                line_field &= ~(1 << (entry * P["PL_W"] + P["PL_VALID_BIT"]))
        value |= line_field << P["PD_LINE_LSB"]
        for entry in self.release:
            value |= 1 << (P["PD_REL_LSB"] + entry)
        texel_field = self.junk_texels
        for index in range(LANES * TEXELS):
            texel_field &= ~(1 << (index * P["TE_W"] + P["TE_EN_BIT"]))
        for index, texel in self.texels.items():
            word = 1 << P["TE_EN_BIT"]
            word |= texel.tbank << P["TE_TB_LSB"]
            word |= texel.parity << P["TE_PAR_BIT"]
            word |= texel.column << P["TE_COL_LSB"]
            texel_field &= ~(mask(P["TE_W"]) << (index * P["TE_W"]))
            texel_field |= word << (index * P["TE_W"])
        value |= texel_field << P["PD_TEX_LSB"]
        value |= self.sideband << P["PD_SB_LSB"]
        return value


@dataclass
class TexelRecord:
    """The tx_* record that the model expects. data holds only the enabled texels."""

    slot: int
    err: bool
    qlast: bool
    tvalid: int
    data: dict
    sideband: int
    name: str = ""

    @staticmethod
    def unpack(value):
        tvalid = bits(value, P["TX_TVALID_LSB"], LANES * TEXELS)
        data = {index: bits(value, P["TX_DATA_LSB"] + index * ELEMENT_BITS, ELEMENT_BITS)
                for index in range(LANES * TEXELS)}
        return TexelRecord(slot=bits(value, P["TX_SLOT_LSB"], 8), err=bool(bits(value, P["TX_ERR_BIT"], 1)),
                           qlast=bool(bits(value, P["TX_QLAST_BIT"], 1)), tvalid=tvalid, data=data,
                           sideband=bits(value, P["TX_SB_LSB"], SB_W))

    def differences(self, seen):
        """Field-by-field differences against the record seen at the port, empty when it matches."""
        found = []
        for name in ("slot", "err", "qlast"):
            if getattr(self, name) != getattr(seen, name):
                found.append(f"{name} expected {int(getattr(self, name))} seen {int(getattr(seen, name))}")
        if self.tvalid != seen.tvalid:
            found.append(f"tvalid expected {self.tvalid:08x} seen {seen.tvalid:08x}")
        if self.sideband != seen.sideband:
            found.append(f"sideband differs in bits {self.sideband ^ seen.sideband:x}")
        for index, expected in sorted(self.data.items()):
            if seen.data[index] != expected:
                found.append(f"texel {index} (lane {index // TEXELS}, texel {index % TEXELS}) expected "
                             f"{expected:032x} seen {seen.data[index]:032x}")
        return found


@dataclass
class Outputs:
    tx: TexelRecord = None
    release: dict = field(default_factory=dict)
    pd_credit: bool = False


@dataclass
class Inputs:
    rst_n: bool = True
    pd: PendingPass = None
    line_pend: int = 0
    line_err: int = 0
    fill: tuple = None
    ret_credit: bool = False


class StimulusError(Exception):
    """The testbench broke a rule that the documents place on the neighbours of cpt_data."""


class DataModel:
    """Cycle-level model of cpt_data at its ports. step() takes the inputs of one cycle and
    returns the outputs that the unit must show in that cycle."""

    def __init__(self):
        self.banks = {}
        self.stage_rows = {}
        self.reset()

    def reset(self):
        # the data banks are RAMs and keep their contents, except the rows of the beats that are in the
        # fill write stage when the reset falls, which the reset may or may not let through
        for key, columns in self.stage_rows.items():
            value, known = self.banks[key]
            self.banks[key] = (value, known & ~columns)
        self.stage_rows = {}
        self.queue = deque()
        self.credits = RETURN_CREDITS
        self.credit_arrivals = deque()
        self.staged = set()
        self.next_outputs = Outputs()
        self.credit_outputs = deque()
        self.issued = 0
        self.error_passes = 0
        self.stalls = {"line": 0, "stage": 0, "credit": 0}

    @property
    def occupancy(self):
        return len(self.queue)

    def step(self, cycle, inputs):
        if not inputs.rst_n:
            self.reset()
            return Outputs()

        outputs = self.next_outputs
        outputs.pd_credit = bool(self.credit_outputs and self.credit_outputs[0] == cycle)
        if outputs.pd_credit:
            self.credit_outputs.popleft()
        while self.credit_arrivals and self.credit_arrivals[0] <= cycle:
            self.credit_arrivals.popleft()
            self.credits += 1
            if self.credits > RETURN_CREDITS:
                raise StimulusError(f"cycle {cycle}: more return credits than {RETURN_CREDITS}")

        self.next_outputs = Outputs()
        head = self.queue[0] if self.queue else None
        if head is not None and head[1] < cycle:
            self.try_issue(cycle, head[0], inputs)

        if inputs.ret_credit:
            self.credit_arrivals.append(cycle + RET_CREDIT_DELAY)
        if inputs.pd is not None:
            if len(self.queue) >= PEND_DEPTH:
                raise StimulusError(f"cycle {cycle}: push into a full pending queue")
            self.queue.append((inputs.pd, cycle))
        self.staged = set()
        self.stage_rows = {}
        if inputs.fill is not None:
            self.write_fill(*inputs.fill)
        return outputs

    def waiting_on(self, pending, inputs):
        """Why the pass cannot issue in this cycle, or None."""
        for tbank, setway in pending.line_keys():
            if (inputs.line_pend >> line_number(tbank, setway)) & 1:
                return "line"
        for key in pending.line_keys():
            if key in self.staged:
                return "stage"
        if pending.qfirst and self.credits == 0:
            return "credit"
        return None

    def try_issue(self, cycle, pending, inputs):
        reason = self.waiting_on(pending, inputs)
        if reason is not None:
            self.stalls[reason] += 1
            return
        self.queue.popleft()
        if pending.qfirst:
            self.credits -= 1
        self.issued += 1
        self.error_passes += int(pending.err)
        self.next_outputs = Outputs(tx=self.read(cycle, pending, inputs.line_err),
                                    release={entry: pending.lines[entry] for entry in pending.release})
        self.credit_outputs.append(cycle + PD_CREDIT_DELAY)

    def read(self, cycle, pending, line_err):
        err = pending.err
        tvalid = 0
        data = {}
        for index, texel in pending.texels.items():
            lane = index // TEXELS
            entry = lane * TBANKS + texel.tbank
            if entry not in pending.lines:
                raise StimulusError(f"cycle {cycle}: {pending.name} texel {index} names tag bank {texel.tbank} "
                                    f"without a line entry")
            setway = pending.lines[entry]
            err |= bool((line_err >> line_number(texel.tbank, setway)) & 1)
            width = WIDTH_OF_CLASS[pending.eclass]
            value, known = self.banks.get((texel.tbank, texel.parity, setway), (0, 0))
            element_mask = mask(width) << (texel.column * 32)
            if known & element_mask != element_mask:
                raise StimulusError(f"cycle {cycle}: {pending.name} reads an unwritten element of line "
                                    f"{line_number(texel.tbank, setway)} parity {texel.parity}")
            data[index] = (value & element_mask) >> (texel.column * 32)
            tvalid |= 1 << index
        return TexelRecord(slot=pending.slot, err=err, qlast=pending.qlast, tvalid=tvalid, data=data,
                           sideband=pending.sideband, name=pending.name)

    def write_fill(self, tbank, setway, beat, eclass, data):
        if eclass == ELEM_4B:
            half = mask(ROW_BITS // 2) << (beat * ROW_BITS // 2)
            for parity in (0, 1):
                row = (data >> (parity * ROW_BITS // 2)) & mask(ROW_BITS // 2)
                self.write_row(tbank, parity, setway, row << (beat * ROW_BITS // 2), half)
        else:
            self.write_row(tbank, beat, setway, data, mask(ROW_BITS))
        self.staged.add((tbank, setway))

    def write_row(self, tbank, parity, setway, value, columns):
        key = (tbank, parity, setway)
        old, known = self.banks.get(key, (0, 0))
        self.banks[key] = ((old & ~columns) | (value & columns), known | columns)
        self.stage_rows[key] = self.stage_rows.get(key, 0) | columns
