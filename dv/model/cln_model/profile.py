from dataclasses import dataclass, field

import numpy as np

from . import defs

IMAGE_BYTES = defs.DEFS["CLN_PROF_BYTES"]
HEADER_BYTES = defs.DEFS["CLN_PROF_HDR_BYTES"]
TABLE_SIZE = defs.DEFS["CLN_PROF_ROWS"]
DNA_SYMBOLS = defs.DEFS["CLN_DNA_SYMS"]
MIN_SCORE_FLOOR = -(1 << 31)
FLAG_ADAPTIVE = 1 << defs.DEFS["CLN_PROF_FLAG_ADAPTIVE"]
FLAG_TWO_PIECE = 1 << defs.DEFS["CLN_PROF_FLAG_TWO_PIECE"]
GO2_BYTE = defs.DEFS["CLN_PROF_IMG_GO2_BYTE"]
GE2_BYTE = defs.DEFS["CLN_PROF_IMG_GE2_BYTE"]


@dataclass
class Profile:
    gap_open: int
    gap_extend: int
    band_width: int
    adaptive: bool
    zdrop: int
    min_score: int
    table: np.ndarray = field(repr=False)
    two_piece: bool = False
    gap_open2: int = 0
    gap_extend2: int = 0

    def __post_init__(self):
        self.table = np.asarray(self.table, dtype=np.int64).reshape(TABLE_SIZE, TABLE_SIZE)
        self.adaptive = bool(self.adaptive)
        self.two_piece = bool(self.two_piece)

    @property
    def pieces(self):
        # (open, extend) per gap piece, the second only with the flag set
        first = (self.gap_open, self.gap_extend)
        return (first, (self.gap_open2, self.gap_extend2)) if self.two_piece else (first,)

    @property
    def flags(self):
        return (FLAG_ADAPTIVE if self.adaptive else 0) | (FLAG_TWO_PIECE if self.two_piece else 0)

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
        image[3] = self.flags
        image[4:8] = (self.zdrop & 0xFFFFFFFF).to_bytes(4, "little")
        image[8:12] = (self.min_score & 0xFFFFFFFF).to_bytes(4, "little")
        if self.two_piece:
            image[GO2_BYTE] = self.gap_open2 & 0xFF
            image[GE2_BYTE] = self.gap_extend2 & 0xFF
        image[HEADER_BYTES:] = self.table.astype(np.int8).tobytes()
        return bytes(image)

    @classmethod
    def from_image(cls, image):
        if len(image) < IMAGE_BYTES:
            raise ValueError(f"profile image needs {IMAGE_BYTES} bytes, got {len(image)}")
        table = np.frombuffer(bytes(image[HEADER_BYTES:IMAGE_BYTES]), dtype=np.int8)
        two_piece = bool(image[3] & FLAG_TWO_PIECE)
        return cls(
            gap_open=image[0],
            gap_extend=image[1],
            band_width=image[2],
            adaptive=bool(image[3] & FLAG_ADAPTIVE),
            zdrop=int.from_bytes(image[4:8], "little"),
            min_score=int.from_bytes(image[8:12], "little", signed=True),
            table=table.astype(np.int64).reshape(TABLE_SIZE, TABLE_SIZE),
            two_piece=two_piece,
            gap_open2=image[GO2_BYTE] if two_piece else 0,
            gap_extend2=image[GE2_BYTE] if two_piece else 0,
        )


def range_margin(profile):
    return (max(profile.smax_all, 0) - min(profile.smin_all, 0)
            + 4 * max(open_cost + extend for open_cost, extend in profile.pieces))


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
        (defs.DEFS["CLN_PROF_FLAGS_LSB"], 8, profile.flags),
        (defs.DEFS["CLN_PROF_ZDROP_LSB"], 32, profile.zdrop),
        (defs.DEFS["CLN_PROF_MIN_LSB"], 32, profile.min_score),
        (defs.DEFS["CLN_PROF_SMAX_DNA_LSB"], 8, profile.smax_dna),
        (defs.DEFS["CLN_PROF_SMAX_ALL_LSB"], 8, profile.smax_all),
        (defs.DEFS["CLN_PROF_GO2_LSB"], 8, profile.gap_open2 if profile.two_piece else 0),
        (defs.DEFS["CLN_PROF_GE2_LSB"], 8, profile.gap_extend2 if profile.two_piece else 0),
    )
    row = 0
    for lsb, width, value in fields:
        row |= (value & ((1 << width) - 1)) << lsb
    return row


def table_row(profile, row):
    return int.from_bytes(profile.table[row].astype(np.int8).tobytes(), "little")


def dna_profile(match, mismatch, gap_open, gap_extend, band_width=64, n_score=-1,
                adaptive=False, zdrop=0, min_score=MIN_SCORE_FLOOR, fill=None, two_piece=False, gap_open2=0,
                gap_extend2=0):
    # entries outside the dna rows and columns never score a dna job, but they count in the range check
    table = np.full((TABLE_SIZE, TABLE_SIZE), mismatch if fill is None else fill, dtype=np.int64)
    table[:4, :4] = mismatch
    np.fill_diagonal(table[:4, :4], match)
    table[4, :DNA_SYMBOLS] = n_score
    table[:DNA_SYMBOLS, 4] = n_score
    return Profile(gap_open, gap_extend, band_width, adaptive, zdrop, min_score, table, two_piece, gap_open2,
                   gap_extend2)


def two_piece_dna_profile(match, mismatch, gap_open, gap_extend, gap_open2, gap_extend2, **options):
    return dna_profile(match, mismatch, gap_open, gap_extend, two_piece=True, gap_open2=gap_open2,
                       gap_extend2=gap_extend2, **options)


def race_logic_profile(band_width=64):
    return dna_profile(-1, -2, 0, 1, band_width=band_width, n_score=-2)


def protein_profile(table, gap_open, gap_extend, band_width=64, adaptive=False, zdrop=0,
                    min_score=MIN_SCORE_FLOOR, two_piece=False, gap_open2=0, gap_extend2=0):
    return Profile(gap_open, gap_extend, band_width, adaptive, zdrop, min_score, table,
                   two_piece, gap_open2, gap_extend2)
