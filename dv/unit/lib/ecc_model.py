# =============================================================================
# ecc_model.py
# Reference model of the library SEC-DED codes
# =============================================================================

from itertools import combinations


def weight_vectors(width, weight):
    """Every width-bit vector of the given weight, in ascending order."""
    return sorted(sum(1 << bit for bit in bits) for bits in combinations(range(width), weight))


def rotate_left(value, amount, width):
    mask = (1 << width) - 1
    return ((value << amount) | (value >> (width - amount))) & mask if amount else value


class Secded:
    """Hsiao code with the data in the low bits and the check bits above."""

    def __init__(self, data_w, check_w, columns):
        assert len(columns) == data_w
        self.data_w = data_w
        self.check_w = check_w
        self.code_w = data_w + check_w
        # Column of every code bit, data first, then the unit check columns
        self.columns = list(columns) + [1 << k for k in range(check_w)]

    def check(self, data):
        check = 0
        for bit in range(self.data_w):
            if (data >> bit) & 1:
                check ^= self.columns[bit]
        return check

    def encode(self, data):
        return data | (self.check(data) << self.data_w)

    def decode(self, code):
        """Return data, corrected code, single error and double error."""
        data = code & ((1 << self.data_w) - 1)
        syndrome = self.check(data) ^ (code >> self.data_w)
        corrected = code
        single = False
        if syndrome and syndrome in self.columns:
            corrected ^= 1 << self.columns.index(syndrome)
            single = True
        double = bool(syndrome) and not single
        return corrected & ((1 << self.data_w) - 1), corrected, single, double


# (72,64): the 56 weight-3 columns, then 0x1F rotated left by 0 to 7
SECDED72 = Secded(64, 8, weight_vectors(8, 3) + [rotate_left(0x1F, k, 8) for k in range(8)])

# (13,8): the first eight weight-3 columns
SB_LANE = Secded(8, 5, weight_vectors(5, 3)[:8])

# (44,37) over address bits 39 to 3: the 35 weight-3 columns, then 0x1F, 0x7C
SB_ADDR = Secded(37, 7, weight_vectors(7, 3) + [0x1F, 0x7C])


def addr_match(stored, probe):
    """Return hit (distance 0 or 1) and uncorrectable (distance exactly 2)."""
    distance = bin(stored ^ probe).count("1")
    return distance <= 1, distance == 2
