from . import align, checks, defs, host, mapping, profile, seq
from .align import RangeError, Result, tile_plan
from .profile import (Profile, check_profile, dna_profile, header_row, race_logic_profile,
                      two_piece_dna_profile)
