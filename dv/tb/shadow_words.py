# =============================================================================
# shadow_words.py
# Shadow entry code words across the column slices
# =============================================================================

# Entries are (72,64) code words. The shadow holds them in three column
# slices, so bit b of entry e is bit e * 24 + b % 24 of slice b // 24.
SHADOW_ENTRIES = 95
SHADOW_CODE_BITS = 72
SHADOW_SLICES = 3
SLICE_BITS = SHADOW_CODE_BITS // SHADOW_SLICES
SLICE_MASK = (1 << SLICE_BITS) - 1


class ShadowWords:
    """Whole entry code words of one kun_shadow instance."""

    def __init__(self, shadow, name="u_shadow"):
        self.shadow = shadow
        self.name = name

    def slices(self):
        return [self.shadow.g_slice[k].u_array.entry_q for k in range(SHADOW_SLICES)]

    def read(self, entry):
        code = 0
        for k, array in enumerate(self.slices()):
            part = int(array.value) >> (entry * SLICE_BITS) & SLICE_MASK
            code |= part << (k * SLICE_BITS)
        return code

    def flip(self, entry, mask):
        """XORs mask into the entry and returns the upset word.

        The deposits land in the next ReadWrite phase, so a read in the same
        step still gives the old word. The result is worked out from the
        read instead.
        """
        code = 0
        for k, array in enumerate(self.slices()):
            flat = int(array.value)
            part = mask >> (k * SLICE_BITS) & SLICE_MASK
            if part:
                array.value = flat ^ part << (entry * SLICE_BITS)
            code |= ((flat >> (entry * SLICE_BITS) & SLICE_MASK) ^ part) << (k * SLICE_BITS)
        return code

    def where(self, entry):
        return f"{self.name} entry {entry}"
