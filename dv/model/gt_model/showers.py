import math
import random
from dataclasses import dataclass

from .readout import CHANNELS, NUM_LINKS, SAMPLE_MAX

PEDESTAL = 100
NOISE_RMS = 2.0
SHAPE = (0.0, 0.3, 1.0, 0.7, 0.4, 0.2)
CENTRAL_SHARE = 0.6
ENERGY_RANGE = (1000, 20000)
SHOWER_FRACTION = 0.5
CRYSTALS_PER_SIDE = 5
PILEUP_AMPLITUDE = (100, 2000)
PILEUP_SHIFTS = (-2, 2)


def crystal_position(link, channel):
    """Row and column of a crystal across the tile, channel c at row c / 5 and column c % 5 of its tower."""
    tower_row, tower_col = divmod(link, 8)
    row, col = divmod(channel, CRYSTALS_PER_SIDE)
    return CRYSTALS_PER_SIDE * tower_row + row, CRYSTALS_PER_SIDE * tower_col + col


def shifted_shape(shift):
    """The pulse shape moved later by `shift` samples, zero outside the six samples."""
    return tuple(SHAPE[i - shift] if 0 <= i - shift < len(SHAPE) else 0.0 for i in range(len(SHAPE)))


@dataclass
class Shower:
    tower: int
    channel: int
    energy: float


class ShowerSource:
    """The shower and noise model of the throughput target, reproducible per event."""

    def __init__(self, seed, fraction=SHOWER_FRACTION, energy=ENERGY_RANGE, pileup=0.0,
                 pileup_amplitude=PILEUP_AMPLITUDE):
        self.seed = seed
        self.fraction = fraction
        self.energy = energy
        self.pileup_fraction = pileup
        self.pileup_amplitude = pileup_amplitude

    def shower(self, ordinal):
        rng = random.Random(self.seed * 1_000_033 + ordinal)
        if rng.random() >= self.fraction:
            return None
        return Shower(rng.randrange(NUM_LINKS), rng.randrange(CHANNELS), rng.uniform(*self.energy))

    def pileup(self, ordinal, link):
        """Pile-up pulses of one link as {channel: (amplitude, shift)}, none in the shower's tower."""
        if not self.pileup_fraction:
            return {}
        # a generator of its own, so the noise of every sample is the same with pile-up as without
        rng = random.Random(((self.seed * 1_000_033 + ordinal) * 64 + link + 1) * 2 + 1)
        shower = self.shower(ordinal)
        pulses = {}
        for channel in range(CHANNELS):
            hit = rng.random() < self.pileup_fraction
            amplitude = rng.uniform(*self.pileup_amplitude)
            shift = rng.choice(PILEUP_SHIFTS)
            if hit and not (shower is not None and shower.tower == link):
                pulses[channel] = (amplitude, shift)
        return pulses

    def samples(self, ordinal, link):
        """25 channels of six samples for readout link `link` of the event at L1A `ordinal`."""
        rng = random.Random((self.seed * 1_000_033 + ordinal) * 64 + link + 1)
        shower = self.shower(ordinal)
        pileup = self.pileup(ordinal, link)
        centre = crystal_position(shower.tower, shower.channel) if shower else None
        result = []
        for channel in range(CHANNELS):
            amplitude = 0.0
            if shower is not None:
                row, col = crystal_position(link, channel)
                distance = abs(row - centre[0]) + abs(col - centre[1])
                amplitude = CENTRAL_SHARE * shower.energy * math.exp(-distance)
            extra, shift = pileup.get(channel, (0.0, 0))
            result.append([
                min(max(round(amplitude * weight + extra * shifted + PEDESTAL + rng.gauss(0.0, NOISE_RMS)), 0),
                    SAMPLE_MAX)
                for weight, shifted in zip(SHAPE, shifted_shape(shift))
            ])
        return result


class SparseSource:
    """Pedestal and noise with a few pulses of random height, for bit-exact suppression tests."""

    def __init__(self, seed, occupancy=0.15, height=(5, 3000), pedestal=PEDESTAL, noise=NOISE_RMS):
        self.seed = seed
        self.occupancy = occupancy
        self.height = height
        self.pedestal = pedestal
        self.noise = noise

    def shower(self, ordinal):
        return None

    def samples(self, ordinal, link):
        rng = random.Random((self.seed * 1_000_037 + ordinal) * 64 + link + 1)
        result = []
        for _ in range(CHANNELS):
            amplitude = rng.randint(*self.height) if rng.random() < self.occupancy else 0
            result.append([
                min(max(round(amplitude * weight + self.pedestal + rng.gauss(0.0, self.noise)), 0), SAMPLE_MAX)
                for weight in SHAPE
            ])
        return result
