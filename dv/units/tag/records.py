from dataclasses import dataclass, field

from units.include_params import P
from units.include_params import field as bits

LANES = 4
TBANKS = 8
SETS = 16
WAYS = 4
TRACKERS = 96
LINES = TBANKS * SETS * WAYS
LINE_ADDR_BITS = 34
TEXELS = 8

TEX_BITS = LANES * TEXELS * P["TE_W"]
FILLS_PER_CYCLE = 4
ECLASSES = (P["CPT_ELEM_4B"], P["CPT_ELEM_8B"], P["CPT_ELEM_16B"])


def line_index(tbank, set_index, way):
    return (tbank * SETS + set_index) * WAYS + way


@dataclass
class Pass:
    """One pass as cpt_addr sends it. lines maps (lane, tbank) to (address, set)."""

    slot: int = 0
    err: bool = False
    qfirst: bool = True
    qlast: bool = True
    eclass: int = 0
    lines: dict = field(default_factory=dict)
    tex: int = 0
    sideband: int = 0
    name: str = ""
    # address and set bits of entries whose valid bit is clear, (lane, tbank) -> (address, set)
    idle: dict = field(default_factory=dict)

    def set_of(self, key):
        if key in self.lines:
            return self.lines[key][1]
        return self.idle.get(key, (0, 0))[1]

    def pack(self):
        value = self.slot << P["PS_SLOT_LSB"]
        value |= int(self.err) << P["PS_ERR_BIT"]
        value |= int(self.qfirst) << P["PS_QFIRST_BIT"]
        value |= int(self.qlast) << P["PS_QLAST_BIT"]
        value |= self.eclass << P["PS_ECLASS_LSB"]
        for (lane, tbank), (address, set_index) in self.lines.items():
            entry = 1 << P["LE_VALID_BIT"]
            entry |= address << P["LE_ADDR_LSB"]
            entry |= set_index << P["LE_SET_LSB"]
            value |= entry << (P["PS_LINE_LSB"] + (lane * TBANKS + tbank) * P["LE_W"])
        for (lane, tbank), (address, set_index) in self.idle.items():
            entry = address << P["LE_ADDR_LSB"] | set_index << P["LE_SET_LSB"]
            value |= entry << (P["PS_LINE_LSB"] + (lane * TBANKS + tbank) * P["LE_W"])
        value |= self.tex << P["PS_TEX_LSB"]
        value |= self.sideband << P["PS_SB_LSB"]
        return value

    def owners(self):
        """(lane, tbank) of every entry that owns its lookup: the lowest lane naming the line."""
        owner = {}
        for tbank in range(TBANKS):
            seen = {}
            for lane in range(LANES):
                if (lane, tbank) in self.lines:
                    address, set_index = self.lines[(lane, tbank)]
                    key = (address, set_index)
                    if key not in seen:
                        seen[key] = lane
                    owner[(lane, tbank)] = (seen[key], tbank)
        return owner


@dataclass
class Pending:
    """One pending queue entry as cpt_tag writes it."""

    slot: int
    err: bool
    qfirst: bool
    qlast: bool
    lines: dict
    sets: dict
    release: set
    tex: int
    sideband: int

    @classmethod
    def unpack(cls, value):
        lines = {}
        sets = {}
        release = set()
        for lane in range(LANES):
            for tbank in range(TBANKS):
                entry = bits(value, P["PD_LINE_LSB"] + (lane * TBANKS + tbank) * P["PL_W"], P["PL_W"])
                sets[(lane, tbank)] = bits(entry, P["PL_SET_LSB"], P["CPT_SET_W"])
                if entry >> P["PL_VALID_BIT"] & 1:
                    lines[(lane, tbank)] = (
                        bits(entry, P["PL_SET_LSB"], P["CPT_SET_W"]),
                        bits(entry, P["PL_WAY_LSB"], P["CPT_WAY_W"]),
                    )
                if value >> (P["PD_REL_LSB"] + lane * TBANKS + tbank) & 1:
                    release.add((lane, tbank))
        return cls(
            slot=bits(value, P["PD_SLOT_LSB"], P["CPT_SLOT_W"]),
            err=bool(value >> P["PD_ERR_BIT"] & 1),
            qfirst=bool(value >> P["PD_QFIRST_BIT"] & 1),
            qlast=bool(value >> P["PD_QLAST_BIT"] & 1),
            lines=lines,
            sets=sets,
            release=release,
            tex=bits(value, P["PD_TEX_LSB"], TEX_BITS),
            sideband=bits(value, P["PD_SB_LSB"], P["SB_W"]),
        )


def check_layout():
    """The testbench packs records from the include files and relies on these widths."""
    assert P["PS_W"] == P["PS_SB_LSB"] + P["SB_W"]
    assert P["LE_W"] == 1 + LINE_ADDR_BITS + P["CPT_SET_W"]
    assert P["PL_W"] == 1 + P["CPT_SET_W"] + P["CPT_WAY_W"]
    assert P["CPT_TRACKERS"] == TRACKERS
    assert P["CPT_TBANKS"] == TBANKS and P["CPT_SETS"] == SETS and P["CPT_WAYS"] == WAYS
    assert P["CPT_TEXELS"] == TEXELS and P["PS_SB_LSB"] == P["PS_TEX_LSB"] + TEX_BITS
    assert P["CPT_SETWAY_W"] == P["CPT_SET_W"] + P["CPT_WAY_W"] and P["CPT_FILLS_PER_CYCLE"] == FILLS_PER_CYCLE
