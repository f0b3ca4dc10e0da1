from dataclasses import dataclass, field
from fractions import Fraction

SYMBOLS_PER_FRAME = 204
SEGMENTS = 13
SAMPLE_RATE_HZ = 512e6 / 63
TSP_BYTES = 188
RS_BYTES = 204
SLOT_SAMPLES = 408

# segment numbers from the lowest to the highest frequency
SEGMENT_ORDER = (11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12)
SEGMENT_POSITION = {s: p for p, s in enumerate(SEGMENT_ORDER)}

GI_FRACTION = {0: Fraction(1, 4), 1: Fraction(1, 8), 2: Fraction(1, 16), 3: Fraction(1, 32)}

MODULATIONS = ("dqpsk", "qpsk", "16qam", "64qam")
MOD_CODE = {"dqpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}
MOD_BITS = {"dqpsk": 2, "qpsk": 2, "16qam": 4, "64qam": 6}

RATES = ("1/2", "2/3", "3/4", "5/6", "7/8")
RATE_CODE = {r: i for i, r in enumerate(RATES)}
RATE_FRACTION = {r: Fraction(r) for r in RATES}

# interleaving length I per mode and length code
TI_LENGTH = {1: (0, 4, 8, 16), 2: (0, 2, 4, 8), 3: (0, 1, 2, 4)}
# delay-adjustment symbols added at the transmitter per mode and length code
TI_ADJUST = {1: (0, 28, 56, 112), 2: (0, 14, 28, 56), 3: (0, 109, 14, 28)}

# TSPs per segment per frame in mode 1
TSP_PER_SEGMENT_MODE1 = {
    2: (12, 16, 18, 20, 21),
    4: (24, 32, 36, 40, 42),
    6: (36, 48, 54, 60, 63),
}


def fft_size(mode):
    return 1024 << mode


def seg_carriers(mode):
    return 108 << (mode - 1)


def seg_data_carriers(mode):
    return 96 << (mode - 1)


def total_carriers(mode):
    return SEGMENTS * seg_carriers(mode) + 1


def gi_samples(mode, gi):
    return int(fft_size(mode) * GI_FRACTION[gi])


def symbol_samples(mode, gi):
    return fft_size(mode) + gi_samples(mode, gi)


def frame_samples(mode, gi):
    return SYMBOLS_PER_FRAME * symbol_samples(mode, gi)


def slots_per_frame(mode, gi):
    return frame_samples(mode, gi) // SLOT_SAMPLES


def ti_frames(mode, code):
    total = 95 * TI_LENGTH[mode][code] + TI_ADJUST[mode][code]
    assert total % SYMBOLS_PER_FRAME == 0
    return total // SYMBOLS_PER_FRAME


@dataclass
class Layer:
    modulation: str = "qpsk"
    rate: str = "1/2"
    interleave: int = 0
    segments: int = 13

    def bits(self):
        return MOD_BITS[self.modulation]

    def coherent(self):
        return self.modulation != "dqpsk"


@dataclass
class Config:
    mode: int = 1
    gi: int = 1
    layers: list = field(default_factory=lambda: [Layer()])
    partial: bool = False

    def __post_init__(self):
        assert self.mode in (1, 2, 3) and self.gi in GI_FRACTION
        assert 1 <= len(self.layers) <= 3
        assert sum(layer.segments for layer in self.layers) == SEGMENTS
        for layer in self.layers:
            assert layer.modulation in MOD_CODE and layer.rate in RATE_CODE
            assert 0 <= layer.interleave <= 3 and layer.segments >= 1
        if self.partial:
            assert self.layers[0].segments == 1

    def layer_segments(self, index):
        start = sum(layer.segments for layer in self.layers[:index])
        return list(range(start, start + self.layers[index].segments))

    def segment_layer(self):
        owner = []
        for index, layer in enumerate(self.layers):
            owner += [index] * layer.segments
        return owner

    def segment_coherent(self):
        return [self.layers[l].coherent() for l in self.segment_layer()]

    def cells_per_symbol(self, index):
        return seg_data_carriers(self.mode) * self.layers[index].segments

    def tsp_per_frame(self, index):
        layer = self.layers[index]
        per_seg = TSP_PER_SEGMENT_MODE1[layer.bits()][RATE_CODE[layer.rate]]
        return per_seg * layer.segments << (self.mode - 1)

    def slots(self):
        return slots_per_frame(self.mode, self.gi)

    def ti_length(self, index):
        return TI_LENGTH[self.mode][self.layers[index].interleave]

    def ti_adjust(self, index):
        return TI_ADJUST[self.mode][self.layers[index].interleave]

    def ti_frames(self, index):
        return ti_frames(self.mode, self.layers[index].interleave)

    def max_ti_frames(self):
        return max(self.ti_frames(i) for i in range(len(self.layers)))

    def frame_lag(self, index):
        """Whole frames a layer's packets wait at the transmitter, so that
        every layer of a multiplex frame leaves the receiver together."""
        return self.max_ti_frames() - self.ti_frames(index)

    def bytes_two_symbols(self, index):
        layer = self.layers[index]
        coded = 2 * self.cells_per_symbol(index) * layer.bits()
        info = Fraction(coded) * RATE_FRACTION[layer.rate]
        assert info.denominator == 1 and info.numerator % 8 == 0
        return info.numerator // 8

    def byte_adjust(self, index):
        frame_bytes = self.tsp_per_frame(index) * RS_BYTES
        return frame_bytes - 11 * RS_BYTES - self.bytes_two_symbols(index)

    def cell_adjust(self, index):
        return 2 * self.cells_per_symbol(index) - 120
