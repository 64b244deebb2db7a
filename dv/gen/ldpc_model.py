# QC-LDPC code model and hard decoder twin

"""Code profiles, encoding, CRC framing and the gradient bit-flipping rule.

The decoder here follows the hard decoder rule of the interface
specification (section "Hard decoder") and serves as an independent twin of
the SystemVerilog reference model. Bits are held as uint8 arrays of N = nb x Z
entries, codeword bit i at index i.
"""

import zlib

import numpy as np

# Reset values of HARD_THRESH0 and HARD_THRESH1, index d - 1 holds T(d)
DEFAULT_THRESH = [2, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12]
DEFAULT_MAX_ITER = 16
MAX_ROWS = 12
BEAT_BITS = 256


class Profile:
    """Base matrix given as circulants (row, col, shift) in load order."""

    def __init__(self, name, mb, nb, z, entries):
        self.name = name
        self.mb = mb
        self.nb = nb
        self.z = z
        self.kb = nb - mb
        self.n = nb * z
        self.k = self.kb * z
        self.entries = list(entries)
        self.columns = [[] for _ in range(nb)]
        for row, col, shift in self.entries:
            self.columns[col].append((row, shift))
        for col in self.columns:
            col.sort()
        self._build_edges()

    def _build_edges(self):
        checks = []
        bits = []
        lane = np.arange(self.z)
        for row, col, shift in self.entries:
            checks.append(row * self.z + lane)
            bits.append(col * self.z + (lane + shift) % self.z)
        self.edge_check = np.concatenate(checks)
        self.edge_bit = np.concatenate(bits)
        degree = np.array([len(c) for c in self.columns])
        self.bit_degree = np.repeat(degree, self.z)

    def plane_beats(self):
        return -(-self.n // BEAT_BITS)

    def syndrome(self, x):
        ones = np.bincount(self.edge_check, weights=x[self.edge_bit],
                           minlength=self.mb * self.z)
        return (ones.astype(np.int64) & 1).astype(np.uint8)

    def write(self, path, header):
        with open(path, "w", encoding="ascii") as out:
            out.write(header + "\n")
            out.write(f"{self.mb} {self.nb} {self.z}\n")
            for row, col, shift in self.entries:
                out.write(f"{row} {col} {shift}\n")


def crc32(data):
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def bits_to_bytes(bits):
    return np.packbits(bits, bitorder="little")


def bytes_to_bits(data, count):
    return np.unpackbits(np.asarray(data, dtype=np.uint8),
                         bitorder="little")[:count]


def frame_payload(data):
    """Append the zlib CRC-32 of data, least significant byte first."""
    crc = crc32(data)
    tail = np.array([(crc >> (8 * i)) & 0xFF for i in range(4)], np.uint8)
    return np.concatenate([np.asarray(data, np.uint8), tail])


def payload_crc_ok(profile, x):
    payload = bits_to_bytes(x[:profile.k])
    stored = int.from_bytes(bytes(payload[-4:]), "little")
    return crc32(payload[:-4]) == stored


def plane_lines(profile, x):
    """Hex beats of a plane, bit 255 of each beat first, padding zero."""
    total = profile.plane_beats() * BEAT_BITS
    padded = np.zeros(total, np.uint8)
    padded[:profile.n] = x
    raw = bits_to_bytes(padded)
    lines = []
    for beat in range(profile.plane_beats()):
        chunk = raw[beat * 32:(beat + 1) * 32]
        lines.append(bytes(chunk[::-1]).hex())
    return lines


def write_planes(path, header, profile, planes):
    with open(path, "w", encoding="ascii") as out:
        out.write(header + "\n")
        out.write(f"count {len(planes)} beats {profile.plane_beats()}\n")
        for x in planes:
            out.write("\n".join(plane_lines(profile, x)) + "\n")


def hard_decode(profile, y, max_iter=DEFAULT_MAX_ITER, thresh=None):
    """Return (converged, iterations, corrected, initial, final, x)."""
    thresh = DEFAULT_THRESH if thresh is None else thresh
    table = np.array([0] + list(thresh), np.int64)
    column_thresh = table[profile.bit_degree]
    active = profile.bit_degree > 0
    x = y.copy()
    s = profile.syndrome(x)
    initial = int(s.sum())
    relax = 0
    iteration = 0
    converged = initial == 0
    while not converged and iteration < max_iter:
        iteration += 1
        unsatisfied = np.bincount(profile.edge_bit,
                                  weights=s[profile.edge_check],
                                  minlength=profile.n).astype(np.int64)
        energy = unsatisfied + (x ^ y)
        limit = np.maximum(column_thresh - relax, 1)
        flips = active & (energy >= limit)
        x ^= flips.astype(np.uint8)
        if not flips.any():
            relax = min(relax + 1, 15)
        s = profile.syndrome(x)
        converged = not s.any()
    corrected = int((x != y).sum())
    return converged, iteration, corrected, initial, int(s.sum()), x
