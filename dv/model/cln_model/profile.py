from dataclasses import dataclass, field

import numpy as np

from . import defs

IMAGE_BYTES = defs.DEFS["CLN_PROF_BYTES"]
HEADER_BYTES = defs.DEFS["CLN_PROF_HDR_BYTES"]
TABLE_SIZE = defs.DEFS["CLN_PROF_ROWS"]
DNA_SYMBOLS = defs.DEFS["CLN_DNA_SYMS"]
MIN_SCORE_FLOOR = -(1 << 31)


@dataclass
class Profile:
    gap_open: int
    gap_extend: int
    band_width: int
    adaptive: bool
    zdrop: int
    min_score: int
    table: np.ndarray = field(repr=False)

    def __post_init__(self):
        self.table = np.asarray(self.table, dtype=np.int64).reshape(TABLE_SIZE, TABLE_SIZE)
        self.adaptive = bool(self.adaptive)

    @property
    def smax_dna(self):
        return int(self.table[:DNA_SYMBOLS, :DNA_SYMBOLS].max())

    @property
    def smax_all(self):
        return int(self.table.max())

    @property
    def smin_all(self):
        return int(self.table.min())

    def to_image(self):
        image = bytearray(IMAGE_BYTES)
        image[0] = self.gap_open & 0xFF
        image[1] = self.gap_extend & 0xFF
        image[2] = self.band_width & 0xFF
        image[3] = 1 << defs.DEFS["CLN_PROF_FLAG_ADAPTIVE"] if self.adaptive else 0
        image[4:8] = (self.zdrop & 0xFFFFFFFF).to_bytes(4, "little")
        image[8:12] = (self.min_score & 0xFFFFFFFF).to_bytes(4, "little")
        image[HEADER_BYTES:] = self.table.astype(np.int8).tobytes()
        return bytes(image)

    @classmethod
    def from_image(cls, image):
        if len(image) < IMAGE_BYTES:
            raise ValueError(f"profile image needs {IMAGE_BYTES} bytes, got {len(image)}")
        table = np.frombuffer(bytes(image[HEADER_BYTES:IMAGE_BYTES]), dtype=np.int8)
        return cls(
            gap_open=image[0],
            gap_extend=image[1],
            band_width=image[2],
            adaptive=bool(image[3] >> defs.DEFS["CLN_PROF_FLAG_ADAPTIVE"] & 1),
            zdrop=int.from_bytes(image[4:8], "little"),
            min_score=int.from_bytes(image[8:12], "little", signed=True),
            table=table.astype(np.int64).reshape(TABLE_SIZE, TABLE_SIZE),
        )


def range_margin(profile):
    return (max(profile.smax_all, 0) - min(profile.smin_all, 0)
            + 4 * (profile.gap_open + profile.gap_extend))


def check_profile(profile, num_cells=64):
    if not 1 <= profile.band_width <= num_cells:
        return "REJECTED"
    if range_margin(profile) > defs.RANGE_LIMIT:
        return "REJECTED"
    return "DONE"


def header_row(profile):
    fields = (
        (defs.DEFS["CLN_PROF_GO_LSB"], 8, profile.gap_open),
        (defs.DEFS["CLN_PROF_GE_LSB"], 8, profile.gap_extend),
        (defs.DEFS["CLN_PROF_WIDTH_LSB"], 8, profile.band_width),
        (defs.DEFS["CLN_PROF_FLAGS_LSB"], 8, int(profile.adaptive) << defs.DEFS["CLN_PROF_FLAG_ADAPTIVE"]),
        (defs.DEFS["CLN_PROF_ZDROP_LSB"], 32, profile.zdrop),
        (defs.DEFS["CLN_PROF_MIN_LSB"], 32, profile.min_score),
        (defs.DEFS["CLN_PROF_SMAX_DNA_LSB"], 8, profile.smax_dna),
        (defs.DEFS["CLN_PROF_SMAX_ALL_LSB"], 8, profile.smax_all),
    )
    row = 0
    for lsb, width, value in fields:
        row |= (value & ((1 << width) - 1)) << lsb
    return row


def table_row(profile, row):
    return int.from_bytes(profile.table[row].astype(np.int8).tobytes(), "little")


def dna_profile(match, mismatch, gap_open, gap_extend, band_width=64, n_score=-1,
                adaptive=False, zdrop=0, min_score=MIN_SCORE_FLOOR, fill=None):
    # entries outside the dna rows and columns never score a dna job, but they count in the range check
    table = np.full((TABLE_SIZE, TABLE_SIZE), mismatch if fill is None else fill, dtype=np.int64)
    table[:4, :4] = mismatch
    np.fill_diagonal(table[:4, :4], match)
    table[4, :DNA_SYMBOLS] = n_score
    table[:DNA_SYMBOLS, 4] = n_score
    return Profile(gap_open, gap_extend, band_width, adaptive, zdrop, min_score, table)


def race_logic_profile(band_width=64):
    return dna_profile(-1, -2, 0, 1, band_width=band_width, n_score=-2)


def protein_profile(table, gap_open, gap_extend, band_width=64, adaptive=False, zdrop=0,
                    min_score=MIN_SCORE_FLOOR):
    return Profile(gap_open, gap_extend, band_width, adaptive, zdrop, min_score, table)
