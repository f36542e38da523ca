import numpy as np

LANES = 8
CHANNELS_PER_CYCLE = 4
CHANNEL_BLOCKS = 16
HEADER_BYTES = 128


class Sizes:
    def __init__(self, log2_points):
        self.log2_points = log2_points
        self.points = 1 << log2_points
        self.frame_cycles = self.points // LANES
        self.channels = self.points // 2
        self.block_channels = self.channels // CHANNEL_BLOCKS
        self.block_cycles = self.block_channels // CHANNELS_PER_CYCLE


def bit_reverse(index, bits):
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for b in range(bits):
        result |= ((index >> b) & 1) << (bits - 1 - b)
    return result
