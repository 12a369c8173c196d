from dataclasses import dataclass


@dataclass(frozen=True)
class Build:
    small: bool
    num_slots: int
    lanes: int
    sample_rate: float

    @property
    def mask_bits(self):
        return (1 << self.num_slots) - 1


LARGE = Build(small=False, num_slots=16, lanes=4, sample_rate=384e6)
SMALL = Build(small=True, num_slots=8, lanes=2, sample_rate=192e6)


def build_for(small_build):
    return SMALL if int(small_build) else LARGE
