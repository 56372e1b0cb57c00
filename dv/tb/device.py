# =============================================================================
# device.py
# Device range model with counted reads
# =============================================================================

from collections import Counter

from cocotb.utils import get_sim_time

DEVICE_BASE = 0x1000_0000
DEVICE_SIZE = 0x1000


class Device:
    """Byte-addressed registers in one device range.

    A read returns the stored value and counts one read per accessed
    address, which stands for the read side effect that replay must never
    repeat. Writes store and are logged.
    """

    def __init__(self, base=DEVICE_BASE, size=DEVICE_SIZE, name="device"):
        self.base = base
        self.size = size
        self.name = name
        self.store = bytearray(size)
        self.read_counts = Counter()
        self.read_log = []
        self.write_log = []

    def contains(self, addr, length=1):
        return self.base <= addr and addr + length <= self.base + self.size

    def preset(self, addr, data):
        offset = addr - self.base
        self.store[offset:offset + len(data)] = data

    def read(self, addr, size):
        length = 1 << size
        offset = addr - self.base
        value = int.from_bytes(self.store[offset:offset + length], "little")
        self.read_counts[addr] += 1
        self.read_log.append((get_sim_time("ns"), addr, length, value))
        return value

    def write(self, lane_addr, data, strb):
        offset = lane_addr - self.base
        for byte in range(8):
            if strb >> byte & 1:
                self.store[offset + byte] = (data >> (8 * byte)) & 0xFF
        self.write_log.append((get_sim_time("ns"), lane_addr, data, strb))

    def stores(self):
        """Byte writes in order as (address, value)."""
        result = []
        for _, lane, data, strb in self.write_log:
            for byte in range(8):
                if strb >> byte & 1:
                    result.append((lane + byte, (data >> (8 * byte)) & 0xFF))
        return result
